// Random legal requests for the LFSR jump harness, so the simulator checks its properties.
module mls_lfsr_jump_prove_tb;

  localparam int unsigned CYCLES = 40000;

  logic               clk;
  logic               rst_n;
  logic               req_valid;
  logic        [31:0] req_taps;
  logic        [31:0] req_init;
  logic        [19:0] req_length;
  logic        [19:0] req_base;
  logic signed [20:0] req_delta;
  logic               track;
  int unsigned        tracked_left;
  int unsigned        worst_wait;

  mls_lfsr_jump_prove u_prove (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_req_valid (req_valid),
      .i_req_taps  (req_taps),
      .i_req_init  (req_init),
      .i_req_length(req_length),
      .i_req_base  (req_base),
      .i_req_delta (req_delta),
      .i_track     (track)
  );

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // STIMULUS
  // Four tap words in turn force builds while units are busy, and requests come in bursts
  initial begin
    rst_n        = 1'b0;
    req_valid    = 1'b0;
    req_taps     = '0;
    req_init     = '0;
    req_length   = 20'd1;
    req_base     = '0;
    req_delta    = '0;
    track        = 1'b0;
    tracked_left = 0;
    worst_wait   = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      if (!req_valid || u_prove.accept) begin
        req_valid  = ($urandom_range(99) < (((cycle / 2000) % 2 == 1) ? 90 : 10));
        req_taps   = 32'($urandom_range(3));
        req_init   = $urandom;
        req_length = 20'($urandom_range(1, 20'hfffff));
        req_base   = 20'($urandom_range(0, int'(req_length) - 1));
        req_delta  = 21'($signed($urandom_range(0, 2 * (int'(req_length) - 1))) - int'(req_length) + 1);
      end
      track = ($urandom_range(3) == 0);
      @(posedge clk);
      if (u_prove.track_leave) begin
        tracked_left++;
        if (int'(u_prove.wait_r) > worst_wait) begin
          worst_wait = int'(u_prove.wait_r);
        end
      end
      @(negedge clk);
    end

    if (tracked_left < 20) begin
      $error("too few tracked responses: %0d", tracked_left);
    end
    $display("lfsr jump: %0d tracked responses, longest wait %0d cycles", tracked_left, worst_wait);
    $finish;
  end

endmodule

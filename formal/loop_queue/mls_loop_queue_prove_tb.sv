// Random legal traffic for the loop queue harness, so the simulator checks its properties.
module mls_loop_queue_prove_tb;

  localparam int unsigned CYCLES = 20000;
  localparam int unsigned WIDTH = 4;

  logic                    clk;
  logic                    rst_n;
  logic                    push;
  logic        [WIDTH-1:0] entry;
  logic                    pop;
  logic                    track;
  int unsigned             tracked_left;

  mls_loop_queue_prove #(
      .DEPTH(4),
      .WIDTH(WIDTH)
  ) u_prove (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_push (push),
      .i_entry(entry),
      .i_pop  (pop),
      .i_track(track)
  );

  // CLOCK AND RESET
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // STIMULUS
  // Inputs change away from the rising edge, and pops are offered only while the head is valid
  initial begin
    rst_n        = 1'b0;
    push         = 1'b0;
    entry        = '0;
    pop          = 1'b0;
    track        = 1'b0;
    tracked_left = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      logic burst;
      burst = (cycle / 200) % 2 == 1;
      push  = ($urandom_range(99) < (burst ? 90 : 40));
      entry = WIDTH'($urandom);
      track = ($urandom_range(9) == 0);
      #1;
      pop = u_prove.valid && ($urandom_range(99) < (burst ? 20 : 60));
      @(posedge clk);
      if (u_prove.track_leave) begin
        tracked_left++;
      end
      @(negedge clk);
    end

    if (tracked_left == 0) begin
      $error("no tracked entry left the queue");
    end
    $display("loop queue: %0d tracked entries checked", tracked_left);
    $finish;
  end

endmodule

// Random legal traffic for the lane dump FIFO harness, so the simulator checks its properties.
module mls_lane_fifo_prove_tb;

  import mls_pkg::*;

  localparam int unsigned CYCLES = 20000;

  logic        clk;
  logic        rst_n;
  logic        push;
  dump_t       dump;
  logic        pop;
  logic        track;
  int unsigned tracked_left;
  int unsigned full_seen;

  mls_lane_fifo_prove u_prove (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_push (push),
      .i_dump (dump),
      .i_pop  (pop),
      .i_track(track)
  );

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // STIMULUS
  // Pushes stop while the FIFO shows full, and the loop engine pops in bursts and pauses
  initial begin
    rst_n        = 1'b0;
    push         = 1'b0;
    dump         = '0;
    pop          = 1'b0;
    track        = 1'b0;
    tracked_left = 0;
    full_seen    = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      logic stall;
      stall = (cycle / 150) % 3 == 2;
      push  = !u_prove.full && ($urandom_range(99) < 50);
      for (int word = 0; word < $bits(dump_t); word += 32) begin
        dump[word+:32] = $urandom;
      end
      track = ($urandom_range(7) == 0);
      pop   = u_prove.valid && !stall && ($urandom_range(99) < 60);
      @(posedge clk);
      if (u_prove.track_leave) begin
        tracked_left++;
      end
      if (u_prove.full) begin
        full_seen++;
      end
      @(negedge clk);
    end

    if (tracked_left == 0 || full_seen == 0) begin
      $error("traffic too thin: %0d tracked dumps, %0d full cycles", tracked_left, full_seen);
    end
    $display("lane fifo: %0d tracked dumps checked, %0d full cycles", tracked_left, full_seen);
    $finish;
  end

endmodule

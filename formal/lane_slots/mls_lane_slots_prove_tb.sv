// Frames with resets in mid-frame for the lane slot harness, so the simulator checks its properties.
module mls_lane_slots_prove_tb;

  localparam int unsigned CYCLES = 20000;

  logic        clk;
  logic        rst_n;
  int unsigned frames_checked;

  mls_lane_slots_prove #(
      .SLOTS_USED(16)
  ) u_prove (
      .i_clk  (clk),
      .i_rst_n(rst_n)
  );

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // The RAM wrappers check their read address on every edge, reset or not, so the checks wait
  // until the first reset edge has cleared the sequencer.
  initial begin
    $assertoff;
    @(posedge clk);
    #1 $asserton;
  end

  // STIMULUS
  // A reset lands now and then at a random frame cycle
  initial begin
    rst_n          = 1'b0;
    frames_checked = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      rst_n = ($urandom_range(1999) != 0);
      @(posedge clk);
      if (rst_n && u_prove.tick && u_prove.frame_seen_r && u_prove.served_once) begin
        frames_checked++;
      end
      @(negedge clk);
    end

    if (frames_checked < 100) begin
      $error("too few frames checked: %0d", frames_checked);
    end
    $display("lane slots: %0d frames checked", frames_checked);
    $finish;
  end

endmodule

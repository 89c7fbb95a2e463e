// Snapshot schedules on a running sample time for the snapshot harness, so the simulator checks its properties.
module mls_snapshot_prove_tb;

  import mls_pkg::*;

  localparam int unsigned CYCLES = 40000;

  logic        clk;
  logic        rst_n;
  logic        snap_enable;
  stime_t      snap_epoch;
  logic [31:0] snap_period;
  stime_t      time_next;
  logic        meas_ready;
  int unsigned snapshots;

  mls_snapshot_prove #(
      .CHANNELS(4)
  ) u_prove (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_snap_enable(snap_enable),
      .i_snap_epoch (snap_epoch),
      .i_snap_period(snap_period),
      .i_time_next  (time_next),
      .i_meas_ready (meas_ready)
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

  // SAMPLE TIME
  // The next sample time steps once a frame, in its last cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      time_next <= '0;
    end else if (u_prove.frame_last) begin
      time_next <= time_next + stime_t'(1);
    end
  end

  // STIMULUS
  // Short periods keep both halves busy, so some snapshots are dropped, and the schedule is
  // restarted now and then
  initial begin
    rst_n       = 1'b0;
    snap_enable = 1'b0;
    snap_epoch  = stime_t'(5);
    snap_period = 32'd2;
    meas_ready  = 1'b0;
    snapshots   = 0;
    repeat (3) @(negedge clk);
    rst_n       = 1'b1;
    snap_enable = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      meas_ready = ($urandom_range(99) < 60);
      if ($urandom_range(2999) == 0) begin
        snap_enable = 1'b0;
        snap_period = 32'($urandom_range(1, 4));
        snap_epoch  = time_next + stime_t'($urandom_range(1, 8));
      end else begin
        snap_enable = 1'b1;
      end
      @(posedge clk);
      if (rst_n && u_prove.frame_last && u_prove.snap && u_prove.all_written) begin
        snapshots++;
      end
      @(negedge clk);
    end

    if (snapshots < 20) begin
      $error("too few snapshots stored: %0d", snapshots);
    end
    $display("snapshot: %0d snapshots stored", snapshots);
    $finish;
  end

endmodule

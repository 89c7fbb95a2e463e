// Snapshot schedule bench with sample times that cross the 2^32 boundary.
module mls_snap_sched_tb;
  import mls_pkg::*;

  localparam int unsigned CHANNELS = 4;
  localparam int unsigned RUNS = 40;
  localparam int unsigned FRAMES = 600;

  logic             i_clk;
  logic             i_rst_n;
  logic             frame_last;
  stime_t           time_next;
  logic             snap_enable;
  stime_t           snap_epoch;
  logic      [31:0] snap_period;
  logic             snap;
  logic             wr_valid    [LANES];
  snap_t            wr_entry    [LANES];
  logic             meas_valid;
  meas_rec_t        meas;
  logic             drop;
  logic      [31:0] drop_number;
  logic      [31:0] drops;

  mls_snapshot #(
      .CHANNELS(CHANNELS)
  ) u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_frame_last   (frame_last),
      .i_time_next    (time_next),
      .i_snap_enable  (snap_enable),
      .i_snap_epoch   (snap_epoch),
      .i_snap_period  (snap_period),
      .o_snap         (snap),
      .i_snap_wr_valid(wr_valid),
      .i_snap_wr      (wr_entry),
      .o_meas_valid   (meas_valid),
      .i_meas_ready   (1'b1),
      .o_meas         (meas),
      .o_drop         (drop),
      .o_drop_number  (drop_number),
      .o_snap_drops   (drops)
  );

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    assign wr_valid[lane] = 1'b0;
    assign wr_entry[lane] = '0;
  end

  initial i_clk = 1'b0;
  always #1 i_clk = !i_clk;

  // REFERENCE SCHEDULE
  // A plain 64-bit add, checked against the snapshot samples and record times.
  stime_t      expect_next;
  stime_t      expect_times [$];
  int unsigned errors;
  int unsigned taken;
  int unsigned crossings;

  // records arrive in snapshot order, one per channel
  int unsigned record_index;
  always @(posedge i_clk) begin
    if (i_rst_n && meas_valid) begin
      if (expect_times.size() == 0) begin
        $display("FAIL record at %0d with no snapshot expected", meas[1]);
        errors++;
      end else if (meas[1] != expect_times[0]) begin
        $display("FAIL record time %0d, expected %0d", meas[1], expect_times[0]);
        errors++;
      end
      record_index++;
      if (record_index == CHANNELS) begin
        record_index = 0;
        if (expect_times.size() != 0) void'(expect_times.pop_front());
      end
    end
    if (i_rst_n && drop) begin
      $display("FAIL snapshot %0d dropped", drop_number);
      errors++;
    end
  end

  initial begin
    logic expect_snap;
    errors = 0;
    taken = 0;
    crossings = 0;
    for (int run = 0; run < int'(RUNS); run++) begin
      int unsigned start_upper;
      i_rst_n      = 1'b0;
      frame_last   = 1'b0;
      snap_enable  = 1'b0;
      record_index = 0;
      expect_times.delete();
      time_next   = {$urandom(), 32'hFFFF_FFFF - 32'($urandom_range(400, 0))};
      start_upper = time_next[63:32];
      snap_epoch  = time_next + stime_t'($urandom_range(6, 1));
      case (run % 4)
        0: snap_period = 32'($urandom_range(3, 1));
        1: snap_period = 32'($urandom_range(60, 1));
        2: snap_period = 32'hFFFF_FFFF - 32'($urandom_range(5, 0));
        default: snap_period = $urandom();
      endcase
      repeat (4) @(negedge i_clk);
      i_rst_n = 1'b1;
      repeat (3) @(negedge i_clk);
      snap_enable = 1'b1;
      expect_next = snap_epoch;
      expect_snap = 1'b0;
      for (int count = 0; count < int'(FRAMES); count++) begin
        for (int cycle = 0; cycle < int'(FRAME_CYCLES); cycle++) begin
          frame_last = (cycle == int'(FRAME_CYCLES) - 1);
          if (cycle == 0 && count > 0 && (snap != expect_snap)) begin
            $display("FAIL run %0d sample %0d snap %0d, expected %0d", run, time_next - 1, snap,
                     expect_snap);
            errors++;
          end
          @(negedge i_clk);
        end
        expect_snap = (time_next == expect_next);
        if (expect_snap) begin
          expect_times.push_back(time_next);
          expect_next = expect_next + stime_t'(snap_period);
          taken++;
        end
        time_next  = time_next + 1'b1;

        // A new schedule now and then, sometimes in the frame right after a carry
        frame_last = 1'b0;
        if ((run % 2 == 1) && ($urandom_range(99, 0) == 0)) begin
          snap_enable = 1'b0;
          @(negedge i_clk);
          snap_epoch = time_next + stime_t'($urandom_range(3, 1));
          @(negedge i_clk);
          snap_enable = 1'b1;
          expect_next = snap_epoch;
        end
      end
      if (time_next[63:32] != start_upper) crossings++;
      // the last snapshot is collected at the end of its frame and drains in the next
      snap_enable = 1'b0;
      repeat (3) begin
        for (int cycle = 0; cycle < int'(FRAME_CYCLES); cycle++) begin
          frame_last = (cycle == int'(FRAME_CYCLES) - 1);
          @(negedge i_clk);
        end
      end
      frame_last = 1'b0;
      if (expect_times.size() != 0) begin
        $display("FAIL run %0d: %0d snapshots gave no records", run, expect_times.size());
        errors++;
      end
    end

    if (taken < RUNS * 10 || crossings != RUNS) begin
      $display("FAIL only %0d snapshots and %0d boundary crossings", taken, crossings);
      errors++;
    end
    if (errors == 0) begin
      $display("PASS snapshot schedule: %0d snapshots over %0d crossings of 2^32", taken,
               crossings);
    end
    $display("%0d passed, %0d failed", (errors == 0) ? 1 : 0, (errors == 0) ? 0 : 1);
    $finish;
  end

endmodule

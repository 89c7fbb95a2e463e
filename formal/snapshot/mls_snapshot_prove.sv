// Proof harness of the snapshot: every channel taken in the same frame.
module mls_snapshot_prove
  import mls_pkg::*;
  import mls_lane_pkg::*;
#(
    parameter int unsigned CHANNELS = 4
) (
    input logic          i_clk,
    input logic          i_rst_n,
    input logic          i_snap_enable,
    input stime_t        i_snap_epoch,
    input logic   [31:0] i_snap_period,
    input stime_t        i_time_next,
    input logic          i_meas_ready
);

  localparam int unsigned LANE_CHANNELS = CHANNELS / LANES;
  localparam int unsigned CODE_READERS = 3;
  localparam int unsigned COUNT_W = 2;

  // FRAME COUNTER
  logic [FRAME_W-1:0] frame_r;
  logic [FRAME_W-1:0] frame_next;
  logic               tick;
  logic               frame_last;

  assign frame_next = (32'(frame_r) == FRAME_CYCLES - 1) ? '0 : frame_r + FRAME_W'(1);
  assign tick       = (frame_r == '0);
  assign frame_last = (32'(frame_r) == FRAME_CYCLES - 1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_r <= '0;
    end else begin
      frame_r <= frame_next;
    end
  end

  // SNAPSHOT SCHEDULE AND STORE
  logic      snap;
  logic      snap_wr_valid[LANES];
  snap_t     snap_wr      [LANES];
  logic      meas_valid;
  meas_rec_t meas;
  logic      drop;
  logic [31:0] drop_number;
  logic [31:0] snap_drops;

  mls_snapshot #(
      .CHANNELS(CHANNELS)
  ) u_snapshot (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_frame_last   (frame_last),
      .i_time_next    (i_time_next),
      .i_snap_enable  (i_snap_enable),
      .i_snap_epoch   (i_snap_epoch),
      .i_snap_period  (i_snap_period),
      .o_snap         (snap),
      .i_snap_wr_valid(snap_wr_valid),
      .i_snap_wr      (snap_wr),
      .o_meas_valid   (meas_valid),
      .i_meas_ready   (i_meas_ready),
      .o_meas         (meas),
      .o_drop         (drop),
      .o_drop_number  (drop_number),
      .o_snap_drops   (snap_drops)
  );

  // LANES
  // Only the frame and the snapshot strobe reach the capture, so the other inputs are tied off.
  logic       band_slip[2];
  chan_cfg_t  chan_cfg [SLOTS];
  logic       code_change [SLOTS];
  logic       cr_valid [CODE_READERS];
  code_addr_t cr_addr  [CODE_READERS];

  always_comb begin
    band_slip = '{default: 1'b0};
    for (int slot = 0; slot < int'(SLOTS); slot++) begin
      chan_cfg[slot] = '0;
      code_change[slot] = 1'b0;
    end
    for (int reader = 0; reader < int'(CODE_READERS); reader++) begin
      cr_valid[reader] = 1'b0;
      cr_addr[reader]  = '0;
    end
  end

  for (genvar lane = 0; lane < int'(LANES); lane++) begin : g_lane
    logic              upd_late;
    logic              load_refused;
    logic              load_applied;
    logic [SLOT_W-1:0] late_slot;
    logic              dump_valid;
    dump_t             dump;
    logic              boundary_valid;
    logic [SLOT_W-1:0] boundary_slot;
    stime_t            boundary_sample;
    logic              cw_ready;
    logic              cr_ready [CODE_READERS];
    logic              cr_rvalid[CODE_READERS];
    code_word_t        cr_rdata;
    logic [ SLOTS-1:0] reload_req;

    mls_lane #(
        .LANE      (lane),
        .SLOTS_USED(LANE_CHANNELS),
        .CODE_CHIPS(1023),
        .ACC_WIDTH (20)
    ) u_lane (
        .i_clk            (i_clk),
        .i_rst_n          (i_rst_n),
        .i_tick           (tick),
        .i_frame_next     (frame_next),
        .i_time           ('0),
        .i_time_next      ('0),
        .i_sample         ('0),
        .i_snap           (snap),
        .i_band_slip      (band_slip),
        .i_glb_cfg        ('0),
        .i_chan_cfg       (chan_cfg),
        .i_code_change    (code_change),
        .i_upd_valid      (1'b0),
        .i_upd_slot       ('0),
        .i_upd            ('0),
        .o_upd_late       (upd_late),
        .o_load_refused   (load_refused),
        .o_load_applied   (load_applied),
        .o_late_slot      (late_slot),
        .o_dump_valid     (dump_valid),
        .i_dump_pop       (1'b0),
        .o_dump           (dump),
        .o_boundary_valid (boundary_valid),
        .o_boundary_slot  (boundary_slot),
        .o_boundary_sample(boundary_sample),
        .o_snap_valid     (snap_wr_valid[lane]),
        .o_snap           (snap_wr[lane]),
        .i_cw_valid       (1'b0),
        .o_cw_ready       (cw_ready),
        .i_cw_addr        ('0),
        .i_cw_data        ('0),
        .i_cw_corrupt     (1'b0),
        .i_cr_valid       (cr_valid),
        .o_cr_ready       (cr_ready),
        .i_cr_addr        (cr_addr),
        .o_cr_rvalid      (cr_rvalid),
        .o_cr_rdata       (cr_rdata),
        .o_cr_ok          (),
        .i_verify_reload  ('0),
        .o_reload_req     (reload_req),
        .i_reload_done    (1'b0),
        .i_reload_slot    ('0),
        .i_reload_ok      (1'b0)
    );
  end

  // CAPTURES PER FRAME
  // Snapshot writes of each channel since the last tick, held at 2, and the strobe of the frame.
  logic [CHANNELS-1:0][COUNT_W-1:0] taken_r;
  logic               frame_snap_r;
  logic               snap_prev_r;
  logic               frame_seen_r;
  logic               taken_as_strobe;
  logic               all_written;
  logic               channel_in_range;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_snap_r <= 1'b0;
      snap_prev_r  <= 1'b0;
      frame_seen_r <= 1'b0;
      for (int c = 0; c < int'(CHANNELS); c++) begin
        taken_r[c] <= '0;
      end
    end else begin
      snap_prev_r <= snap;
      if (tick) begin
        frame_snap_r <= snap;
        frame_seen_r <= 1'b1;
      end
      for (int c = 0; c < int'(CHANNELS); c++) begin
        logic hit;
        hit = 1'b0;
        for (int lane = 0; lane < int'(LANES); lane++) begin
          if (snap_wr_valid[lane] && (snap_wr[lane].channel == chan_t'(c))) begin
            hit = 1'b1;
          end
        end
        if (tick) begin
          taken_r[c] <= '0;
        end else if (hit && (taken_r[c] != 2'd2)) begin
          taken_r[c] <= taken_r[c] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    taken_as_strobe  = 1'b1;
    all_written      = 1'b1;
    channel_in_range = 1'b1;
    for (int c = 0; c < int'(CHANNELS); c++) begin
      if (taken_r[c] != COUNT_W'(frame_snap_r)) begin
        taken_as_strobe = 1'b0;
      end
      if (!u_snapshot.written_r[u_snapshot.write_buf_r][c]) begin
        all_written = 1'b0;
      end
    end
    for (int lane = 0; lane < int'(LANES); lane++) begin
      if (snap_wr_valid[lane] && (32'(snap_wr[lane].channel) >= CHANNELS)) begin
        channel_in_range = 1'b0;
      end
    end
  end

  // PROPERTIES
`ifdef FORMAL
  // verilator lint_off PROCASSINIT
  logic started_r = 1'b0;
  // verilator lint_on PROCASSINIT

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  m_reset_first :
  assume property (@(posedge i_clk) started_r || !i_rst_n);

  a_strobe_held :
  assert property (@(posedge i_clk) !started_r || !i_rst_n || tick || snap == snap_prev_r);
  a_strobe_in_frame :
  assert property (@(posedge i_clk) !started_r || !i_rst_n || !frame_seen_r || tick || snap == frame_snap_r);
  a_taken_once :
  assert property (@(posedge i_clk) !started_r || !i_rst_n || !tick || !frame_seen_r || taken_as_strobe);
  a_channel_range :
  assert property (@(posedge i_clk) !started_r || !i_rst_n || channel_in_range);
  a_stored_all :
  assert property (@(posedge i_clk) !started_r || !i_rst_n || !frame_last || !snap || all_written);

  c_snapshot_stored :
  cover property (@(posedge i_clk) started_r && i_rst_n && frame_last && snap && all_written);
`else
  a_strobe_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !tick |-> snap == snap_prev_r);
  a_strobe_in_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) frame_seen_r && !tick |-> snap == frame_snap_r);
  a_taken_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tick && frame_seen_r |-> taken_as_strobe);
  a_channel_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) channel_in_range);
  a_stored_all :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) frame_last && snap |-> all_written);
`endif

endmodule

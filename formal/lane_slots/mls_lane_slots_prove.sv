// Proof harness of the lane slot sequencer: every used slot once per frame.
module mls_lane_slots_prove
  import mls_pkg::*;
  import mls_lane_pkg::*;
#(
    parameter int unsigned SLOTS_USED = 16
) (
    input logic i_clk,
    input logic i_rst_n
);

  localparam int unsigned CODE_READERS = 3;
  localparam int unsigned COUNT_W = 2;

  // FRAME COUNTER
  // Counts as the time base does: cycle 0 out of reset, the tick in cycle 0.
  logic [FRAME_W-1:0] frame_r;
  logic [FRAME_W-1:0] frame_next;
  logic               tick;

  assign frame_next = (32'(frame_r) == FRAME_CYCLES - 1) ? '0 : frame_r + FRAME_W'(1);
  assign tick       = (frame_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_r <= '0;
    end else begin
      frame_r <= frame_next;
    end
  end

  // LANE
  // Only the frame inputs reach the sequencer, so the other inputs are tied off.
  logic         band_slip   [           2];
  chan_cfg_t    chan_cfg    [       SLOTS];
  logic         code_change [       SLOTS];
  logic         cr_valid    [CODE_READERS];
  code_addr_t   cr_addr     [CODE_READERS];
  logic         cr_ready    [CODE_READERS];
  logic         cr_rvalid   [CODE_READERS];
  logic         upd_late;
  logic         load_refused;
  logic         load_applied;
  logic [SLOT_W-1:0] late_slot;
  logic         dump_valid;
  dump_t        dump;
  logic         boundary_valid;
  logic [SLOT_W-1:0] boundary_slot;
  stime_t       boundary_sample;
  logic         snap_valid;
  snap_t        snap;
  logic         cw_ready;
  code_word_t   cr_rdata;
  logic [SLOTS-1:0] reload_req;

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

  mls_lane #(
      .LANE      (0),
      .SLOTS_USED(SLOTS_USED),
      .CODE_CHIPS(1023),
      .ACC_WIDTH (20)
  ) u_dut (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_tick           (tick),
      .i_frame_next     (frame_next),
      .i_time           ('0),
      .i_time_next      ('0),
      .i_sample         ('0),
      .i_snap           (1'b0),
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
      .o_snap_valid     (snap_valid),
      .o_snap           (snap),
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

  // SERVICE COUNTS
  // Reads of the state RAM (issue) and write-backs of each slot since the last tick, held at 2.
  logic               issue;
  logic [ SLOT_W-1:0] issue_slot;
  logic               write_back;
  logic [ SLOT_W-1:0] write_back_slot;
  logic [SLOTS-1:0][COUNT_W-1:0] issued_r;
  logic [SLOTS-1:0][COUNT_W-1:0] written_r;
  logic               frame_seen_r;
  logic               served_once;
  logic               written_after_issue;

  assign issue           = u_dut.p0_valid;
  assign issue_slot      = u_dut.p0_slot;
  assign write_back      = u_dut.wb_valid;
  assign write_back_slot = u_dut.wb_slot;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_seen_r <= 1'b0;
      for (int slot = 0; slot < int'(SLOTS); slot++) begin
        issued_r[slot]  <= '0;
        written_r[slot] <= '0;
      end
    end else begin
      if (tick) begin
        frame_seen_r <= 1'b1;
      end
      for (int slot = 0; slot < int'(SLOTS); slot++) begin
        if (tick) begin
          issued_r[slot]  <= COUNT_W'(issue && (issue_slot == SLOT_W'(slot)));
          written_r[slot] <= COUNT_W'(write_back && (write_back_slot == SLOT_W'(slot)));
        end else begin
          if (issue && (issue_slot == SLOT_W'(slot)) && (issued_r[slot] != 2'd2)) begin
            issued_r[slot] <= issued_r[slot] + 1'b1;
          end
          if (write_back && (write_back_slot == SLOT_W'(slot)) && (written_r[slot] != 2'd2)) begin
            written_r[slot] <= written_r[slot] + 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    served_once         = 1'b1;
    written_after_issue = 1'b1;
    for (int slot = 0; slot < int'(SLOTS); slot++) begin
      if (issued_r[slot] != COUNT_W'(slot < int'(SLOTS_USED))) begin
        served_once = 1'b0;
      end
      if (written_r[slot] != COUNT_W'(slot < int'(SLOTS_USED))) begin
        served_once = 1'b0;
      end
      if (written_r[slot] > issued_r[slot]) begin
        written_after_issue = 1'b0;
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

  a_frame_follows :
  assert property (@(posedge i_clk) !started_r || !i_rst_n || u_dut.frame_cycle_r == frame_r);
  a_served_once :
  assert property (@(posedge i_clk) !started_r || !i_rst_n || !tick || !frame_seen_r || served_once);
  a_written_after_issue :
  assert property (@(posedge i_clk) !started_r || !i_rst_n || tick || written_after_issue);
  a_write_in_frame :
  assert property (@(posedge i_clk) !started_r || !i_rst_n || !write_back || !tick);

  c_frame_served :
  cover property (@(posedge i_clk) started_r && i_rst_n && tick && frame_seen_r && served_once);
`else
  a_frame_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) u_dut.frame_cycle_r == frame_r);
  a_served_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tick && frame_seen_r |-> served_once);
  a_written_after_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !tick |-> written_after_issue);
  a_write_in_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_back |-> !tick);
`endif

endmodule

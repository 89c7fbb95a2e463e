// Proof harness of the verification unit: a handover load goes only to a target that is IDLE or LOST.
module mls_verify_handover_prove
  import mls_pkg::*;
  import mls_verify_pkg::*;
#(
    parameter int unsigned CHANNELS = 4
) (
    input logic                               i_clk,
    input logic                               i_rst_n,
    input logic                               i_tick,
    input logic         [      FRAME_W-1:0]   i_frame_cycle,
    input stime_t                             i_time,
    input sample_pair_t                       i_sample,
    input glb_cfg_t                           i_glb_cfg,
    input chan_cfg_t    [     CHANNELS-1:0]   i_chan_cfg,
    input logic         [     CHANNELS-1:0][2:0] i_chan_state,
    input logic         [     CHANNELS-1:0]   i_load_busy,
    input reg_req_t                           i_reg_req,
    input logic                               i_cand_valid,
    input acq_result_t                        i_cand,
    input acq_job_t                           i_cand_job,
    input logic                               i_req_valid,
    input task_e                              i_req_kind,
    input estimate_t                          i_req,
    input logic                               i_abort_valid,
    input chan_t                              i_abort_channel,
    input logic                               i_rerun_valid,
    input chan_t                              i_rerun_channel,
    input logic         [        LANES-1:0]   i_cr_ready,
    input logic         [        LANES-1:0]   i_cr_rvalid,
    input code_word_t   [        LANES-1:0]   i_cr_rdata,
    input logic                               i_event_ready
);

  localparam int unsigned INDEX_W = $clog2(CHANNELS);

  // UNIT
  chan_cfg_t     chan_cfg   [CHANNELS];
  chan_state_e   chan_state [CHANNELS];
  logic          cr_ready   [   LANES];
  logic          cr_rvalid  [   LANES];
  code_word_t    cr_rdata   [   LANES];
  logic          cr_ok      [   LANES];
  logic [SLOTS-1:0] reload_raise[LANES];
  logic          reload_done[   LANES];
  logic [SLOT_W-1:0] reload_slot[LANES];
  logic          cr_valid   [   LANES];
  code_addr_t    cr_addr    [   LANES];
  logic [CHANNELS-1:0] code_busy;
  reg_rsp_t      reg_rsp;
  logic          cand_ready;
  logic          load_valid;
  state_load_t   load;
  logic          hend_valid;
  handover_end_t hend;
  logic          event_valid;
  event_t        event_out;

  always_comb begin
    for (int channel = 0; channel < int'(CHANNELS); channel++) begin
      chan_cfg[channel]   = i_chan_cfg[channel];
      chan_state[channel] = chan_state_e'(i_chan_state[channel]);
    end
    for (int lane = 0; lane < int'(LANES); lane++) begin
      cr_ready[lane]  = i_cr_ready[lane];
      cr_rvalid[lane] = i_cr_rvalid[lane];
      cr_rdata[lane]  = i_cr_rdata[lane];
      cr_ok[lane]       = 1'b1;
      reload_done[lane] = 1'b0;
      reload_slot[lane] = '0;
    end
  end

  mls_verify #(
      .CHANNELS  (CHANNELS),
      .CODE_CHIPS(1023),
      .FFT_POINTS(1024)
  ) u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_tick         (i_tick),
      .i_frame_cycle  (i_frame_cycle),
      .i_time         (i_time),
      .i_sample       (i_sample),
      .i_glb_cfg      (i_glb_cfg),
      .i_chan_cfg     (chan_cfg),
      .i_chan_state   (chan_state),
      .i_load_busy    (i_load_busy),
      .o_code_busy    (code_busy),
      .i_reg_req      (i_reg_req),
      .o_reg_rsp      (reg_rsp),
      .i_cand_valid   (i_cand_valid),
      .o_cand_ready   (cand_ready),
      .i_cand         (i_cand),
      .i_cand_job     (i_cand_job),
      .i_req_valid    (i_req_valid),
      .i_req_kind     (i_req_kind),
      .i_req          (i_req),
      .i_abort_valid  (i_abort_valid),
      .i_abort_channel(i_abort_channel),
      .i_rerun_valid  (i_rerun_valid),
      .i_rerun_channel(i_rerun_channel),
      .o_load_valid   (load_valid),
      .o_load         (load),
      .o_hend_valid   (hend_valid),
      .o_hend         (hend),
      .o_cr_valid     (cr_valid),
      .i_cr_ready     (cr_ready),
      .o_cr_addr      (cr_addr),
      .i_cr_rvalid    (cr_rvalid),
      .i_cr_rdata     (cr_rdata),
      .i_cr_ok        (cr_ok),
      .o_reload_raise (reload_raise),
      .i_reload_done  (reload_done),
      .i_reload_slot  (reload_slot),
      .i_reload_ok    (reload_done),
      .o_event_valid  (event_valid),
      .i_event_ready  (i_event_ready),
      .o_event        (event_out)
  );

  // TARGET STATE AT THE LOAD
  // The unit registers a group's load for one cycle, so the state of the cycle before o_load_valid
  // is the one that the group checked when it handed the load over.
  logic [CHANNELS-1:0] free_r;
  logic                handover_load;
  logic                target_free;

  always_ff @(posedge i_clk) begin
    for (int channel = 0; channel < int'(CHANNELS); channel++) begin
      free_r[channel] <= (chan_state[channel] == ST_IDLE) || (chan_state[channel] == ST_LOST);
    end
  end

  assign handover_load = load_valid && (load.kind == TASK_HANDOVER);
  assign target_free   = (32'(load.channel) < CHANNELS) && free_r[INDEX_W'(load.channel)];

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

  a_handover_target_free :
  assert property (@(posedge i_clk) !started_r || !i_rst_n || !handover_load || target_free);

  c_handover_load :
  cover property (@(posedge i_clk) started_r && i_rst_n && handover_load);

`ifdef PROOF_COVER
  // The cover task cuts the dispatch, which verify_target covers, and starts one handover of
  // channel 0 in group 0 on an IDLE channel in the first cycle after reset. Every group's free
  // flags then move its task on at once, to keep the search short.
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) begin
    if (started_r && i_rst_n) begin
      first_r <= 1'b0;
    end
  end

  m_cover_start :
  assume property (@(posedge i_clk) !started_r ||
                   (i_rst_n && (i_chan_state == '0) && (i_load_busy == '0) && i_event_ready && i_tick &&
                    (u_dut.group_start == (first_r ? GROUPS'(1) : '0)) && !u_dut.start_abort &&
                    (u_dut.start_kind == TASK_HANDOVER) && (u_dut.start_task.channel == '0)));

  for (genvar group = 0; group < GROUPS; group++) begin : g_cover
    m_cover_progress :
    assume property (@(posedge i_clk) !started_r ||
                     (u_dut.g_group[group].u_task.prop_done && !u_dut.g_group[group].u_task.prop_busy &&
                      u_dut.g_group[group].u_task.round_done && u_dut.g_group[group].u_task.success &&
                      !u_dut.g_group[group].u_task.refine && !u_dut.g_group[group].u_task.fine_done &&
                      u_dut.g_group[group].u_task.cache_full && u_dut.g_group[group].u_task.lfsr_ready &&
                      !u_dut.g_group[group].u_task.cm_like && !u_dut.g_group[group].u_task.setting_bad &&
                      !u_dut.g_group[group].u_task.unsupported && u_dut.g_group[group].u_task.step_done));
  end
`endif

`ifndef PROOF_COVER
  // INDUCTION HELPERS
  // Two channel fields that the unit never reads carry each channel's number and its complement,
  // so a group's own mux shows which channel it selects. A group starts only while it is IDLE, a
  // handover starts only from a served request, and a group keeps its load fields and its channel
  // select from its start.
  logic started;

  assign started = started_r && i_rst_n;

  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_probe
    m_channel_number :
    assume property (@(posedge i_clk) (i_chan_cfg[channel].pair == chan_t'(channel)) &&
                     (i_chan_cfg[channel].sec_len == ~11'(channel)));
  end

  a_pick_alone :
  assert property (@(posedge i_clk) !started ||
                   !(u_dut.u_dispatch.pick_head_r && u_dut.u_dispatch.pick_store_r) &&
                   !(u_dut.u_dispatch.launch_r &&
                     (u_dut.u_dispatch.pick_head_r || u_dut.u_dispatch.pick_store_r)));
  a_pick_handover :
  assert property (@(posedge i_clk) !started || (u_dut.u_dispatch.pick_kind_r != TASK_HANDOVER) ||
                   u_dut.u_dispatch.pick_request_r);
  a_launch_handover :
  assert property (@(posedge i_clk) !started || !u_dut.u_dispatch.launch_r ||
                   (u_dut.u_dispatch.launch_kind_r != TASK_HANDOVER) ||
                   u_dut.u_dispatch.launch_request_r);

  for (genvar group = 0; group < GROUPS; group++) begin : g_helper
    task_state_e state;
    task_e       kind;
    chan_t       channel;
    chan_cfg_t   cfg;
    state_load_t load_fields;
    logic        picked;

    assign state       = u_dut.g_group[group].u_task.state_r;
    assign kind        = u_dut.g_group[group].u_task.kind_r;
    assign channel     = u_dut.g_group[group].u_task.channel_r;
    assign cfg         = u_dut.g_group[group].cfg;
    assign load_fields = u_dut.g_group[group].u_task.u_report.load_r;
    assign picked      = ((u_dut.u_dispatch.pick_head_r || u_dut.u_dispatch.pick_store_r) &&
                          (u_dut.u_dispatch.pick_group_r == GROUP_W'(group))) ||
                         (u_dut.u_dispatch.launch_r &&
                          (u_dut.u_dispatch.launch_group_r == GROUP_W'(group)));

    a_picked_idle :
    assert property (@(posedge i_clk) !started || !picked || (state == TASK_IDLE));
    a_load_fields :
    assert property (@(posedge i_clk) !started || ((state != TASK_STEP) && (state != TASK_LOAD)) ||
                     ((load_fields.kind == kind) && (load_fields.channel == channel)));
    a_handover_select :
    assert property (@(posedge i_clk) !started || (kind != TASK_HANDOVER) ||
                     ((32'(channel) < CHANNELS) && (cfg.pair == channel) && (cfg.sec_len == ~11'(channel))));
  end
`endif
`else
  a_handover_target_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) handover_load |-> target_free);
`endif

  logic unused;
  assign unused = ^{code_busy, reg_rsp, cand_ready, load, hend_valid, hend, event_valid, event_out};

  for (genvar lane = 0; lane < LANES; lane++) begin : g_unused
    logic unused_lane;
    assign unused_lane = ^{cr_valid[lane], cr_addr[lane]};
  end

endmodule

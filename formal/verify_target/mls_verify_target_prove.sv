// Proof harness of the verification dispatch: one task per channel and the handover and reacquisition flags.
module mls_verify_target_prove
  import mls_pkg::*;
  import mls_verify_pkg::*;
#(
    parameter int unsigned CHANNELS = 4
) (
    input logic                   i_clk,
    input logic                   i_rst_n,
    input reacq_cfg_t             i_reacq,
    input logic                   i_cand_valid,
    input acq_result_t            i_cand,
    input acq_job_t               i_cand_job,
    input logic                   i_req_valid,
    input task_e                  i_req_kind,
    input estimate_t              i_req,
    input logic                   i_abort_valid,
    input chan_t                  i_abort_channel,
    input logic                   i_rerun_valid,
    input chan_t                  i_rerun_channel,
    input logic      [GROUPS-1:0] i_end             // a running task ends
);

  localparam int unsigned INDEX_W = $clog2(CHANNELS);

  chan_cfg_t                     chan_cfg        [CHANNELS];
  logic                          cand_ready;
  logic          [  GROUPS-1:0]  group_start;
  confirm_task_t                 start_task;
  task_e                         start_kind;
  logic                          start_repeat;
  stored_est_t                   estimate;
  logic                          start_abort;
  logic          [ GROUP_W-1:0]  start_abort_group;
  logic                          abort_clears;
  logic          [CHANNELS-1:0]  code_busy;
  logic          [         1:0]  queue_level;
  logic          [CHANNELS-1:0]  req_pending;
  logic          [CHANNELS-1:0]  req_handover;
  logic          [CHANNELS-1:0]  rerun_pending;
  logic                          count_skipped;
  logic                          count_served;
  logic          [         1:0]  count_rerun;

  // GROUP MODEL
  // A group shows busy from the cycle after its start until it ends at will.
  logic          [  GROUPS-1:0]  group_busy_r;
  logic          [ INDEX_W-1:0]  group_channel_r [  GROUPS];
  logic          [CHANNELS-1:0]  channel_busy;
  logic                          group_free;
  logic          [ GROUP_W-1:0]  free_group;
  logic          [ INDEX_W-1:0]  start_channel;

  assign start_channel = INDEX_W'(start_task.channel);

  always_comb begin
    for (int channel = 0; channel < int'(CHANNELS); channel++) begin
      chan_cfg[channel] = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      group_busy_r <= '0;
    end else begin
      for (int group = 0; group < int'(GROUPS); group++) begin
        if (group_start[group]) begin
          group_busy_r[group]    <= 1'b1;
          group_channel_r[group] <= start_channel;
        end else if (i_end[group]) begin
          group_busy_r[group] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    channel_busy = '0;
    group_free   = 1'b0;
    free_group   = '0;
    for (int group = int'(GROUPS) - 1; group >= 0; group--) begin
      if (group_busy_r[group]) begin
        channel_busy[group_channel_r[group]] = 1'b1;
      end else begin
        group_free = 1'b1;
        free_group = GROUP_W'(group);
      end
    end
  end

  mls_verify_dispatch #(
      .CHANNELS  (CHANNELS),
      .CODE_CHIPS(10230)
  ) u_dut (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_chan_cfg         (chan_cfg),
      .i_reacq            (i_reacq),
      .i_cand_valid       (i_cand_valid),
      .o_cand_ready       (cand_ready),
      .i_cand             (i_cand),
      .i_cand_job         (i_cand_job),
      .i_req_valid        (i_req_valid),
      .i_req_kind         (i_req_kind),
      .i_req              (i_req),
      .i_abort_valid      (i_abort_valid),
      .i_abort_channel    (i_abort_channel),
      .i_rerun_valid      (i_rerun_valid),
      .i_rerun_channel    (i_rerun_channel),
      .i_group_busy       (group_busy_r),
      .i_channel_busy     (channel_busy),
      .i_group_free       (group_free),
      .i_free_group       (free_group),
      .o_group_start      (group_start),
      .o_start_task       (start_task),
      .o_start_kind       (start_kind),
      .o_start_repeat     (start_repeat),
      .o_estimate         (estimate),
      .o_start_abort      (start_abort),
      .o_start_abort_group(start_abort_group),
      .o_abort_clears     (abort_clears),
      .o_code_busy        (code_busy),
      .o_queue_level      (queue_level),
      .o_req_pending      (req_pending),
      .o_req_handover     (req_handover),
      .o_rerun_pending    (rerun_pending),
      .o_count_skipped    (count_skipped),
      .o_count_served     (count_served),
      .o_count_rerun      (count_rerun)
  );

  // FLAG HISTORY
  logic [CHANNELS-1:0] handover_flag;
  logic [CHANNELS-1:0] reacq_flag;
  logic [CHANNELS-1:0] handover_req;
  logic [CHANNELS-1:0] abort_hit;
  logic [CHANNELS-1:0] handover_flag_r;
  logic [CHANNELS-1:0] handover_flag_d2_r;
  logic [CHANNELS-1:0] reacq_flag_r;
  logic [CHANNELS-1:0] reacq_flag_d2_r;
  logic [CHANNELS-1:0] handover_req_r;
  logic [CHANNELS-1:0] abort_hit_r;
  logic [CHANNELS-1:0] handover_due_r;  // a served handover starts in this cycle
  logic                replaced_r;  // a pending reacquisition has been replaced

  assign handover_flag = req_pending & req_handover;
  assign reacq_flag    = req_pending & ~req_handover;

  always_comb begin
    for (int channel = 0; channel < int'(CHANNELS); channel++) begin
      handover_req[channel] = i_req_valid && (i_req_kind == TASK_HANDOVER) &&
                              (32'(i_req.channel) == channel);
      abort_hit[channel]    = i_abort_valid && (32'(i_abort_channel) == channel);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      handover_flag_r    <= '0;
      handover_flag_d2_r <= '0;
      reacq_flag_r       <= '0;
      reacq_flag_d2_r    <= '0;
      handover_req_r     <= '0;
      abort_hit_r        <= '0;
      handover_due_r     <= '0;
      replaced_r         <= 1'b0;
    end else begin
      handover_flag_r    <= handover_flag;
      handover_flag_d2_r <= handover_flag_r;
      reacq_flag_r       <= reacq_flag;
      reacq_flag_d2_r    <= reacq_flag_r;
      handover_req_r     <= handover_req;
      abort_hit_r        <= abort_hit;
      handover_due_r     <= handover_flag_r & ~abort_hit_r & ~handover_flag;
      if (|(reacq_flag_r & handover_flag)) begin
        replaced_r <= 1'b1;
      end
    end
  end

  // PROPERTY TERMS
  logic [CHANNELS-1:0] shared;  // channels held by two running groups
  logic                start_free;
  logic                handover_start;
  logic                reacq_start;

  always_comb begin
    logic [CHANNELS-1:0] seen;
    seen   = '0;
    shared = '0;
    for (int group = 0; group < int'(GROUPS); group++) begin
      if (group_busy_r[group]) begin
        shared = shared | (seen & (CHANNELS'(1) << group_channel_r[group]));
        seen   = seen | (CHANNELS'(1) << group_channel_r[group]);
      end
    end
  end

  assign start_free     = (group_start == '0) ||
                          (!channel_busy[start_channel] && ((group_busy_r & group_start) == '0) &&
                           ((group_start & (group_start - 1'b1)) == '0));
  assign handover_start = (group_start != '0) && (start_kind == TASK_HANDOVER);
  assign reacq_start    = (group_start != '0) && (start_kind == TASK_REACQ);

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

  a_start_free :
  assert property (@(posedge i_clk) !started_r || !i_rst_n || start_free);
  a_one_task_per_channel :
  assert property (@(posedge i_clk) !started_r || !i_rst_n || shared == '0);
  a_handover_replaces :
  assert property (@(posedge i_clk) !started_r || !i_rst_n ||
                   (handover_req_r & ~abort_hit_r & ~handover_flag) == '0);
  a_handover_kept :
  assert property (@(posedge i_clk) !started_r || !i_rst_n || handover_due_r == '0 ||
                   (handover_start && (handover_due_r == (CHANNELS'(1) << start_channel))));
  a_handover_from_flag :
  assert property (@(posedge i_clk) !started_r || !i_rst_n || !handover_start ||
                   handover_flag_d2_r[start_channel]);
  a_reacq_from_flag :
  assert property (@(posedge i_clk) !started_r || !i_rst_n || !reacq_start ||
                   reacq_flag_d2_r[start_channel]);

  c_replaced_handover :
  cover property (@(posedge i_clk) started_r && i_rst_n && replaced_r && handover_start &&
                  (channel_busy != '0));
`else
  a_start_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start_free);
  a_one_task_per_channel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) shared == '0);
  a_handover_replaces :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_req_valid && i_req_kind == TASK_HANDOVER && 32'(i_req.channel) < CHANNELS &&
    !(i_abort_valid && i_abort_channel == i_req.channel)
    |=> req_pending[$past(INDEX_W'(i_req.channel))] && req_handover[$past(INDEX_W'(i_req.channel))]);
  a_handover_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (handover_flag_r & ~abort_hit_r & ~handover_flag) != '0
    |=> handover_start &&
        ($past(handover_flag_r & ~abort_hit_r & ~handover_flag) == (CHANNELS'(1) << start_channel)));
  a_handover_from_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    handover_start |-> handover_flag_d2_r[start_channel]);
  a_reacq_from_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    reacq_start |-> reacq_flag_d2_r[start_channel]);
`endif

  logic unused;
  assign unused = ^{cand_ready, start_task, start_repeat, estimate, start_abort, start_abort_group,
                    abort_clears, code_busy, queue_level, rerun_pending, count_skipped, count_served,
                    count_rerun};

endmodule

// Verification and aided search: task queue, request flags, correlator groups and pipelines.
module mls_verify
  import mls_pkg::*;
  import mls_verify_pkg::*;
#(
    parameter int unsigned CHANNELS   = 32,
    parameter int unsigned CODE_CHIPS = 10230,
    parameter int unsigned FFT_POINTS = 65536
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_tick,
    input  logic          [ FRAME_W-1:0] i_frame_cycle,
    input  stime_t                       i_time,
    input  sample_pair_t                 i_sample,
    input  glb_cfg_t                     i_glb_cfg,
    input  chan_cfg_t                    i_chan_cfg     [CHANNELS],
    input  chan_state_e                  i_chan_state   [CHANNELS],
    input  logic          [CHANNELS-1:0] i_load_busy,
    output logic          [CHANNELS-1:0] o_code_busy,
    input  reg_req_t                     i_reg_req,
    output reg_rsp_t                     o_reg_rsp,
    input  logic                         i_cand_valid,
    output logic                         o_cand_ready,
    input  acq_result_t                  i_cand,
    input  acq_job_t                     i_cand_job,
    input  logic                         i_req_valid,
    input  task_e                        i_req_kind,
    input  estimate_t                    i_req,
    input  logic                         i_abort_valid,
    input  chan_t                        i_abort_channel,
    input  logic                         i_rerun_valid,
    input  chan_t                        i_rerun_channel,
    output logic                         o_load_valid,
    output state_load_t                  o_load,
    output logic                         o_hend_valid,
    output handover_end_t                o_hend,
    output logic                         o_cr_valid     [   LANES],
    input  logic                         i_cr_ready     [   LANES],
    output code_addr_t                   o_cr_addr      [   LANES],
    input  logic                         i_cr_rvalid    [   LANES],
    input  code_word_t                   i_cr_rdata     [   LANES],
    output logic                         o_event_valid,
    input  logic                         i_event_ready,
    output event_t                       o_event
);

  localparam int unsigned LANE_CHANNELS = CHANNELS / LANES;
  localparam int unsigned REQUESTERS = 2 * CHANNELS + 1;  // requests, reruns, queue head
  localparam int unsigned REQ_W = $clog2(REQUESTERS);
  localparam int unsigned QUEUE_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned INDEX_W = $clog2(CHANNELS);

  // ROUND ROBIN PICKS
  function automatic logic [REQ_W-1:0] pick_requester(input logic [REQUESTERS-1:0] request,
                                                      input logic [REQ_W-1:0] pointer);
    logic        [REQ_W-1:0] choice;
    logic                    found;
    int unsigned             index;
    choice = pointer;
    found  = 1'b0;
    for (int unsigned step = 0; step < REQUESTERS; step++) begin
      index = 32'(pointer) + step;
      if (index >= REQUESTERS) begin
        index = index - REQUESTERS;
      end
      if (!found && request[index]) begin
        choice = REQ_W'(index);
        found  = 1'b1;
      end
    end
    return choice;
  endfunction

  function automatic logic [GROUP_W-1:0] pick_group(input logic [GROUPS-1:0] request,
                                                    input logic [GROUP_W-1:0] pointer);
    logic [GROUP_W-1:0] choice;
    logic               found;
    logic [GROUP_W-1:0] index;
    choice = pointer;
    found  = 1'b0;
    for (int step = 0; step < GROUPS; step++) begin
      index = pointer + GROUP_W'(step);
      if (!found && request[index]) begin
        choice = index;
        found  = 1'b1;
      end
    end
    return choice;
  endfunction

  // CONFIRMATION QUEUE
  confirm_task_t                   queue_r       [QUEUE_DEPTH];
  logic          [QUEUE_DEPTH-1:0] queue_skip_r;
  logic          [    QUEUE_W-1:0] queue_write_r;
  logic          [    QUEUE_W-1:0] queue_read_r;
  logic          [      QUEUE_W:0] queue_level_r;
  logic                            queue_push;
  logic                            queue_pop;
  confirm_task_t                   incoming;
  confirm_task_t                   head;
  logic                            head_skip;

  assign o_cand_ready = (queue_level_r < (QUEUE_W + 1)'(QUEUE_DEPTH));
  assign queue_push   = i_cand_valid && o_cand_ready;
  assign head         = queue_r[queue_read_r];
  assign head_skip    = queue_skip_r[queue_read_r];

  always_comb begin
    incoming.id          = i_cand_job.id;
    incoming.channel     = i_cand_job.channel;
    incoming.band        = i_cand_job.band;
    incoming.signal_type = i_cand_job.signal_type;
    incoming.half_bin    = i_cand_job.half_bin;
    incoming.carr_word   = i_cand_job.carr_word;
    incoming.code_rate   = i_cand_job.code_rate;
    incoming.dwell       = i_cand_job.dwell;
    incoming.step        = i_cand_job.step;
    incoming.confirm_m   = i_cand_job.confirm_m;
    incoming.confirm_n   = i_cand_job.confirm_n;
    incoming.confirm_thr = i_cand_job.confirm_thr;
    incoming.start       = i_cand.start;
    incoming.count       = i_cand.count;
    for (int rank = 0; rank < CANDIDATES; rank++) begin
      incoming.cand_points[rank] = i_cand.cands[rank][47-:POINT_W];
      incoming.cand_bins[rank]   = i_cand.cands[rank][31:24];
    end
  end

  always_ff @(posedge i_clk) begin
    if (queue_push) begin
      queue_r[queue_write_r] <= incoming;
      queue_skip_r[queue_write_r] <= !i_cand_job.confirm || i_cand.capture_bad || i_cand.aborted ||
                                     (i_cand.count == '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_write_r <= '0;
      queue_read_r  <= '0;
      queue_level_r <= '0;
    end else begin
      if (queue_push) begin
        queue_write_r <= queue_write_r + 1'b1;
      end
      if (queue_pop) begin
        queue_read_r <= queue_read_r + 1'b1;
      end
      queue_level_r <= queue_level_r + (QUEUE_W + 1)'(queue_push) - (QUEUE_W + 1)'(queue_pop);
    end
  end

  // GROUP STATUS
  logic  [  GROUPS-1:0] group_busy;
  chan_t                group_channel [GROUPS];
  logic  [CHANNELS-1:0] channel_busy;
  logic                 group_free;
  logic  [ GROUP_W-1:0] free_group;

  // Each group keeps its channel as a one-hot select, registered at its start,
  // so that no binary channel decode lies ahead of dispatch or the per-channel inputs.
  logic  [CHANNELS-1:0] group_select_r[GROUPS];

  always_comb begin
    channel_busy = '0;
    for (int group = 0; group < GROUPS; group++) begin
      if (group_busy[group]) begin
        channel_busy = channel_busy | group_select_r[group];
      end
    end
  end

  always_comb begin
    group_free = 1'b0;
    free_group = '0;
    for (int group = GROUPS - 1; group >= 0; group--) begin
      if (!group_busy[group]) begin
        group_free = 1'b1;
        free_group = GROUP_W'(group);
      end
    end
  end

  // REQUEST FLAGS
  logic          [  CHANNELS-1:0] req_pending_r;
  logic          [  CHANNELS-1:0] req_handover_r;
  logic          [  CHANNELS-1:0] req_pending_nxt;
  logic          [  CHANNELS-1:0] req_handover_nxt;
  logic          [  CHANNELS-1:0] req_repeat_r;  // flag set by a rerun, not by a request
  logic          [  CHANNELS-1:0] req_repeat_nxt;

  // RERUN FLAGS
  logic          [  CHANNELS-1:0] rerun_pending_r;
  logic          [  CHANNELS-1:0] rerun_pending_nxt;
  logic          [  CHANNELS-1:0] stored_r;  // channel has a confirmation to repeat
  logic          [  CHANNELS-1:0] last_request_r;  // last task came from a request
  logic          [  CHANNELS-1:0] last_handover_r;
  logic                           rerun_request;  // a pulse that repeats a request
  logic                           rerun_handover;

  // DISPATCH
  // A grant is registered before anything acts on it. A queue head starts its
  // group one cycle after the grant. A rerun or a request reads its task from a
  // store in that cycle and starts its group one cycle later. Dispatch pauses
  // until the start, so the group and the channel stay free.
  logic          [REQUESTERS-1:0] requests;
  logic                           head_ready;
  logic          [  CHANNELS-1:0] rerun_ready;
  logic          [     REQ_W-1:0] rr_pointer_r;
  logic          [     REQ_W-1:0] grant;
  logic                           dispatch;
  logic                           dispatch_pause;
  logic                           serve_request;
  logic                           serve_rerun;
  logic          [   INDEX_W-1:0] rerun_index;
  logic          [   INDEX_W-1:0] request_index;
  task_e                          request_kind;

  logic                           pick_head_r;  // queue head that starts a task
  logic                           pick_store_r;  // rerun or request reading its store
  logic                           pick_request_r;
  logic                           pick_repeat_r;
  task_e                          pick_kind_r;
  logic          [   INDEX_W-1:0] pick_index_r;
  logic          [   GROUP_W-1:0] pick_group_r;
  confirm_task_t                  head_r;
  logic                           served_r;
  logic                           rerun_started_r;

  logic                           launch_r;
  logic                           launch_request_r;  // a served request, not a rerun
  logic                           launch_repeat_r;
  task_e                          launch_kind_r;
  logic          [   INDEX_W-1:0] launch_index_r;
  logic          [   GROUP_W-1:0] launch_group_r;
  logic          [    GROUPS-1:0] group_start;
  confirm_task_t                  stored_task;
  confirm_task_t                  request_task;
  confirm_task_t                  start_task;
  task_e                          start_kind;
  logic                           start_repeat;
  estimate_t                      stored_estimate;
  reacq_cfg_t                     reacq_cfg;

  assign dispatch_pause = pick_head_r || pick_store_r || launch_r;
  assign head_ready  = !dispatch_pause && (queue_level_r != '0) &&
                       (head_skip || (group_free && !channel_busy[INDEX_W'(head.channel)]));
  assign rerun_ready = dispatch_pause ? '0 : (group_free ? rerun_pending_r & ~channel_busy : '0);
  assign requests = {
    head_ready, rerun_ready, dispatch_pause ? '0 : (group_free ? req_pending_r & ~channel_busy : '0)
  };
  assign grant = pick_requester(requests, rr_pointer_r);
  assign dispatch = |requests;

  assign queue_pop = dispatch && (grant == REQ_W'(2 * CHANNELS));
  assign serve_rerun = dispatch && (grant >= REQ_W'(CHANNELS)) && (grant < REQ_W'(2 * CHANNELS));
  assign serve_request = dispatch && (grant < REQ_W'(CHANNELS));
  assign rerun_index = INDEX_W'(grant - REQ_W'(CHANNELS));
  assign request_index = INDEX_W'(grant);
  assign request_kind = req_handover_r[request_index] ? TASK_HANDOVER : TASK_REACQ;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_head_r     <= 1'b0;
      pick_store_r    <= 1'b0;
      pick_request_r  <= 1'b0;
      pick_repeat_r   <= 1'b0;
      pick_kind_r     <= TASK_CONFIRM;
      pick_index_r    <= '0;
      pick_group_r    <= '0;
      served_r        <= 1'b0;
      rerun_started_r <= 1'b0;
    end else begin
      pick_head_r     <= queue_pop && !head_skip;
      pick_store_r    <= serve_rerun || serve_request;
      pick_request_r  <= serve_request;
      pick_repeat_r   <= serve_request && req_repeat_r[request_index];
      pick_kind_r     <= serve_request ? request_kind : TASK_CONFIRM;
      pick_index_r    <= serve_request ? request_index : rerun_index;
      pick_group_r    <= free_group;
      served_r        <= serve_request;
      rerun_started_r <= serve_rerun;
    end
  end

  always_ff @(posedge i_clk) begin
    if (queue_pop) begin
      head_r <= head;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      launch_r         <= 1'b0;
      launch_request_r <= 1'b0;
      launch_repeat_r  <= 1'b0;
      launch_kind_r    <= TASK_CONFIRM;
      launch_index_r   <= '0;
      launch_group_r   <= '0;
    end else begin
      launch_r         <= pick_store_r;
      launch_request_r <= pick_request_r;
      launch_repeat_r  <= pick_repeat_r;
      launch_kind_r    <= pick_kind_r;
      launch_index_r   <= pick_index_r;
      launch_group_r   <= pick_group_r;
    end
  end

  always_comb begin
    group_start = '0;
    if (pick_head_r) begin
      group_start[pick_group_r] = 1'b1;
    end
    if (launch_r) begin
      group_start[launch_group_r] = 1'b1;
    end
  end

  assign start_task   = !launch_r ? head_r : launch_request_r ? request_task : stored_task;
  assign start_kind   = launch_r ? launch_kind_r : TASK_CONFIRM;
  assign start_repeat = launch_r && launch_repeat_r;

  for (genvar group = 0; group < GROUPS; group++) begin : g_select
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        group_select_r[group] <= '0;
      end else if (group_start[group]) begin
        group_select_r[group] <= CHANNELS'(1) << INDEX_W'(start_task.channel);
      end
    end
  end

  // REQUESTED TASK
  // A request takes its search settings from the registers and its signal and
  // band from the channel. A reacquisition of an L2C channel is searched on
  // CL, and a handover on CM with two candidates.
  band_e   launch_band;
  signal_e launch_signal;

  assign launch_band   = i_chan_cfg[launch_index_r].band;
  assign launch_signal = i_chan_cfg[launch_index_r].signal_type;

  always_comb begin
    request_task         = '0;
    request_task.channel = chan_t'(launch_index_r);
    request_task.band    = launch_band;
    if (launch_kind_r == TASK_HANDOVER) begin
      request_task.signal_type = ACQ_CM;
    end else begin
      request_task.signal_type = (launch_signal == SIG_L1C) ? ACQ_PILOT : ACQ_CL;
    end
    request_task.carr_word = stored_estimate.phase.carr_rate;
    request_task.code_rate = stored_estimate.phase.code_rate;
    request_task.dwell       = ((launch_signal == SIG_L1C) && (launch_kind_r != TASK_HANDOVER)) ?
                               reacq_cfg.dwell : reacq_cfg.dwell_l2;
    request_task.step = 40'(reacq_cfg.step);
    request_task.confirm_m = reacq_cfg.m;
    request_task.confirm_n = reacq_cfg.n;
    request_task.confirm_thr = reacq_cfg.threshold;
    request_task.start = stored_estimate.sample;
    request_task.count = (launch_kind_r == TASK_HANDOVER) ? 4'd2 : 4'd1;
  end

  // TASK STORE
  mls_ram_1r1w #(
      .WORDS(CHANNELS),
      .WIDTH($bits(confirm_task_t))
  ) u_task_store (
      .i_clk  (i_clk),
      .i_we   (i_rst_n && pick_head_r),
      .i_waddr(INDEX_W'(head_r.channel)),
      .i_wdata(head_r),
      .i_re   (i_rst_n && pick_store_r && !pick_request_r),
      .i_raddr(pick_index_r),
      .o_rdata(stored_task)
  );

  // ESTIMATE STORE
  // The write lags the request by one cycle, as the read lags its grant, so a
  // request in the cycle of its channel's grant still leaves the earlier estimate to the task.
  logic      req_store;
  logic      store_write_r;
  estimate_t store_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      store_write_r <= 1'b0;
    end else begin
      store_write_r <= req_store;
    end
  end

  always_ff @(posedge i_clk) begin
    if (req_store) begin
      store_data_r <= i_req;
    end
  end

  mls_ram_1r1w #(
      .WORDS(CHANNELS),
      .WIDTH($bits(estimate_t))
  ) u_estimate_store (
      .i_clk  (i_clk),
      .i_we   (i_rst_n && store_write_r),
      .i_waddr(INDEX_W'(store_data_r.channel)),
      .i_wdata(store_data_r),
      .i_re   (i_rst_n && pick_store_r && pick_request_r),
      .i_raddr(pick_index_r),
      .o_rdata(stored_estimate)
  );

  logic [INDEX_W-1:0] rerun_channel_index;

  assign rerun_channel_index = INDEX_W'(i_rerun_channel);

  always_comb begin
    rerun_pending_nxt = rerun_pending_r;
    if (serve_rerun) begin
      rerun_pending_nxt[rerun_index] = 1'b0;
    end
    if (i_rerun_valid && (32'(i_rerun_channel) < CHANNELS) && stored_r[rerun_channel_index] &&
        !last_request_r[rerun_channel_index]) begin
      rerun_pending_nxt[rerun_channel_index] = 1'b1;
    end
  end

  assign rerun_request  = i_rerun_valid && (32'(i_rerun_channel) < CHANNELS) &&
                          last_request_r[rerun_channel_index];
  assign rerun_handover = rerun_request && last_handover_r[rerun_channel_index];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rerun_pending_r <= '0;
      stored_r        <= '0;
    end else begin
      rerun_pending_r <= rerun_pending_nxt;
      if (queue_pop && !head_skip) begin
        stored_r[INDEX_W'(head.channel)] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_request_r  <= '0;
      last_handover_r <= '0;
    end else begin
      if (queue_pop && !head_skip) begin
        last_request_r[INDEX_W'(head.channel)] <= 1'b0;
      end
      if (serve_request) begin
        last_request_r[request_index]  <= 1'b1;
        last_handover_r[request_index] <= (request_kind == TASK_HANDOVER);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rr_pointer_r <= '0;
    end else if (dispatch) begin
      rr_pointer_r <= (grant == REQ_W'(REQUESTERS - 1)) ? '0 : grant + 1'b1;
    end
  end

  // A handover replaces a pending reacquisition, never the reverse.
  logic [INDEX_W-1:0] req_index;
  logic [INDEX_W-1:0] abort_index;
  logic               abort_clears;  // the abort removed a pending handover

  assign req_index   = INDEX_W'(i_req.channel);
  assign abort_index = INDEX_W'(i_abort_channel);

  always_comb begin
    req_pending_nxt  = req_pending_r;
    req_handover_nxt = req_handover_r;
    req_repeat_nxt   = req_repeat_r;
    req_store        = 1'b0;
    if (serve_request) begin
      req_pending_nxt[request_index] = 1'b0;
    end

    // A repeated request keeps the estimate stored last for its channel.
    if (rerun_handover) begin
      req_pending_nxt[rerun_channel_index]  = 1'b1;
      req_handover_nxt[rerun_channel_index] = 1'b1;
      req_repeat_nxt[rerun_channel_index]   = 1'b1;
    end else if (rerun_request && !(req_pending_nxt[rerun_channel_index] &&
                                    req_handover_nxt[rerun_channel_index])) begin
      req_pending_nxt[rerun_channel_index]  = 1'b1;
      req_handover_nxt[rerun_channel_index] = 1'b0;
      req_repeat_nxt[rerun_channel_index]   = 1'b1;
    end

    if (i_req_valid && (32'(i_req.channel) < CHANNELS)) begin
      if (i_req_kind == TASK_HANDOVER) begin
        req_pending_nxt[req_index]  = 1'b1;
        req_handover_nxt[req_index] = 1'b1;
        req_repeat_nxt[req_index]   = 1'b0;
        req_store                   = 1'b1;
      end else if ((i_req_kind == TASK_REACQ) &&
                   !(req_pending_nxt[req_index] && req_handover_nxt[req_index])) begin
        req_pending_nxt[req_index]  = 1'b1;
        req_handover_nxt[req_index] = 1'b0;
        req_repeat_nxt[req_index]   = 1'b0;
        req_store                   = 1'b1;
      end
    end
    abort_clears = 1'b0;
    if (i_abort_valid && (32'(i_abort_channel) < CHANNELS) && req_handover_nxt[abort_index]) begin
      abort_clears                 = req_pending_nxt[abort_index];
      req_pending_nxt[abort_index] = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_pending_r  <= '0;
      req_handover_r <= '0;
      req_repeat_r   <= '0;
    end else begin
      req_pending_r  <= req_pending_nxt;
      req_handover_r <= req_handover_nxt;
      req_repeat_r   <= req_repeat_nxt;
    end
  end

  // SETTINGS
  logic         [       15:0] start_lead;

  // GROUPS
  group_ctl_t                 group_ctl          [GROUPS];
  group_cache_t               group_cache        [GROUPS];
  logic         [ GROUPS-1:0] group_result_valid;
  cell_result_t               pipe_result        [ PIPES];
  logic         [ GROUPS-1:0] fetch_valid;
  logic         [ WORD_W-1:0] fetch_word         [GROUPS];
  logic         [ GROUPS-1:0] fetch_accept;
  logic         [ GROUPS-1:0] fetch_rvalid;
  logic         [       31:0] fetch_pilot        [GROUPS];
  logic         [ GROUPS-1:0] load_valid;
  state_load_t                load               [GROUPS];
  logic         [ GROUPS-1:0] load_grant;
  logic         [ GROUPS-1:0] event_valid;
  event_t                     group_event        [GROUPS];
  logic         [ GROUPS-1:0] event_last;
  logic         [ GROUPS-1:0] group_loaded;
  logic         [ GROUPS-1:0] event_grant;
  task_e                      group_kind         [GROUPS];
  logic         [ GROUPS-1:0] group_abort;
  logic         [ GROUPS-1:0] jump_valid;
  logic         [       31:0] jump_taps          [GROUPS];
  logic         [       31:0] jump_init          [GROUPS];
  logic         [       19:0] jump_length        [GROUPS];
  logic         [       19:0] jump_position      [GROUPS];
  logic         [ CELL_W-1:0] jump_cell          [GROUPS];
  logic         [ GROUPS-1:0] jump_accept;
  logic         [ GROUPS-1:0] jump_rsp_valid;
  logic         [       31:0] jump_rsp_state;
  logic         [ CELL_W-1:0] jump_rsp_cell;
  logic         [       31:0] if_l1;
  logic         [       31:0] if_l2;

  // An abort that meets a handover between its grant and its start is held
  // and given to the group in the task's first cycle, where it stops the task.
  logic                       abort_caught;
  logic                       start_abort_r;
  logic                       started_r;
  logic         [GROUP_W-1:0] started_group_r;

  assign abort_caught = i_abort_valid && (32'(i_abort_channel) < CHANNELS) &&
                        ((serve_request && (request_kind == TASK_HANDOVER) &&
                          (request_index == abort_index)) ||
                         (pick_store_r && pick_request_r && (pick_kind_r == TASK_HANDOVER) &&
                          (pick_index_r == abort_index)) ||
                         (launch_r && launch_request_r && (launch_kind_r == TASK_HANDOVER) &&
                          (launch_index_r == abort_index)));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_abort_r   <= 1'b0;
      started_r       <= 1'b0;
      started_group_r <= '0;
    end else begin
      start_abort_r   <= (start_abort_r && !started_r) || abort_caught;
      started_r       <= launch_r;
      started_group_r <= launch_group_r;
    end
  end

  for (genvar group = 0; group < GROUPS; group++) begin : g_abort
    assign group_abort[group] = (i_abort_valid && group_busy[group] &&
                                 (group_kind[group] == TASK_HANDOVER) &&
                                 (group_channel[group] == i_abort_channel)) ||
                                (started_r && start_abort_r &&
                                 (started_group_r == GROUP_W'(group)));
  end

  for (genvar group = 0; group < GROUPS; group++) begin : g_group
    // CHANNEL INPUTS
    chan_cfg_t         cfg;
    logic              load_busy;
    logic        [2:0] state_bits;
    chan_state_e       target_state;

    always_comb begin
      cfg        = '0;
      load_busy  = 1'b0;
      state_bits = '0;
      for (int channel = 0; channel < CHANNELS; channel++) begin
        if (group_select_r[group][channel]) begin
          cfg        = cfg | i_chan_cfg[channel];
          load_busy  = load_busy | i_load_busy[channel];
          state_bits = state_bits | 3'(i_chan_state[channel]);
        end
      end
    end

    assign target_state = chan_state_e'(state_bits);

    mls_verify_task #(
        .FFT_POINTS(FFT_POINTS)
    ) u_task (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_tick          (i_tick),
        .i_frame_cycle   (i_frame_cycle),
        .i_time          (i_time),
        .i_sample        (i_sample),
        .i_glb_cfg       (i_glb_cfg),
        .i_code_len      (cfg.code_len),
        .i_cm_taps       (cfg.cm_taps),
        .i_cm_init       (cfg.cm_init),
        .i_cl_taps       (cfg.cl_taps),
        .i_cl_init       (cfg.cl_init),
        .i_cl_len        (cfg.cl_len),
        .i_load_busy     (load_busy),
        .i_target_state  (target_state),
        .i_start_lead    (start_lead),
        .i_if_l1         (if_l1),
        .i_if_l2         (if_l2),
        .i_start         (group_start[group]),
        .i_task          (start_task),
        .i_kind          (start_kind),
        .i_estimate      (stored_estimate),
        .i_repeat        (start_repeat),
        .i_abort         (group_abort[group]),
        .o_busy          (group_busy[group]),
        .o_channel       (group_channel[group]),
        .o_kind          (group_kind[group]),
        .o_ctl           (group_ctl[group]),
        .o_cache         (group_cache[group]),
        .i_result_valid  (group_result_valid[group]),
        .i_result        (pipe_result[group/2]),
        .o_fetch_valid   (fetch_valid[group]),
        .o_fetch_word    (fetch_word[group]),
        .i_fetch_accept  (fetch_accept[group]),
        .i_fetch_rvalid  (fetch_rvalid[group]),
        .i_fetch_pilot   (fetch_pilot[group]),
        .o_jump_valid    (jump_valid[group]),
        .o_jump_taps     (jump_taps[group]),
        .o_jump_init     (jump_init[group]),
        .o_jump_length   (jump_length[group]),
        .o_jump_position (jump_position[group]),
        .o_jump_cell     (jump_cell[group]),
        .i_jump_accept   (jump_accept[group]),
        .i_jump_rsp_valid(jump_rsp_valid[group]),
        .i_jump_rsp_state(jump_rsp_state),
        .i_jump_rsp_cell (jump_rsp_cell),
        .o_load_valid    (load_valid[group]),
        .o_load          (load[group]),
        .i_load_grant    (load_grant[group]),
        .o_event_valid   (event_valid[group]),
        .o_event         (group_event[group]),
        .o_event_last    (event_last[group]),
        .o_loaded        (group_loaded[group]),
        .i_event_grant   (event_grant[group])
    );
  end

  // PIPELINES
  for (genvar pipe = 0; pipe < PIPES; pipe++) begin : g_pipe
    group_ctl_t   pipe_ctl  [2];
    group_cache_t pipe_cache[2];

    assign pipe_ctl[0]   = group_ctl[2*pipe];
    assign pipe_ctl[1]   = group_ctl[2*pipe+1];
    assign pipe_cache[0] = group_cache[2*pipe];
    assign pipe_cache[1] = group_cache[2*pipe+1];

    mls_verify_pipe u_pipe (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_frame_cycle (i_frame_cycle),
        .i_sample      (i_sample),
        .i_tmboc_mask  (i_glb_cfg.tmboc_mask),
        .i_ctl         (pipe_ctl),
        .i_cache       (pipe_cache),
        .o_result_valid(group_result_valid[2*pipe+:2]),
        .o_result      (pipe_result[pipe])
    );
  end

  // CODE READERS
  logic       [GROUPS-1:0] group_lane;
  code_addr_t              group_addr [GROUPS];

  for (genvar group = 0; group < GROUPS; group++) begin : g_addr
    assign group_lane[group] = (32'(group_channel[group]) >= LANE_CHANNELS);
    assign group_addr[group].slot = SLOT_W'(group_lane[group] ?
                                            32'(group_channel[group]) - LANE_CHANNELS :
                                            32'(group_channel[group]));
    assign group_addr[group].word = 9'(fetch_word[group]);
  end

  logic [GROUPS-1:0] lane_accept[LANES];
  logic [GROUPS-1:0] lane_rvalid[LANES];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic       [ GROUPS-1:0] lane_request;
    logic       [GROUP_W-1:0] lane_pick;
    logic       [GROUP_W-1:0] pointer_r;
    logic       [GROUP_W-1:0] owner_r;
    logic                     request_r;
    logic                     waiting_r;
    code_addr_t               addr_r;
    logic                     take;

    assign lane_request = fetch_valid & ((lane == 0) ? ~group_lane : group_lane);
    assign lane_pick    = pick_group(lane_request, pointer_r);
    assign take         = !request_r && !waiting_r && (|lane_request);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        pointer_r <= '0;
        owner_r   <= '0;
        request_r <= 1'b0;
        waiting_r <= 1'b0;
        addr_r    <= '0;
      end else begin
        if (take) begin
          pointer_r <= lane_pick + 1'b1;
          owner_r   <= lane_pick;
          request_r <= 1'b1;
          addr_r    <= group_addr[lane_pick];
        end else if (request_r && i_cr_ready[lane]) begin
          request_r <= 1'b0;
          waiting_r <= 1'b1;
        end else if (waiting_r && i_cr_rvalid[lane]) begin
          waiting_r <= 1'b0;
        end
      end
    end

    always_comb begin
      lane_accept[lane] = '0;
      lane_rvalid[lane] = '0;
      if (take) begin
        lane_accept[lane][lane_pick] = 1'b1;
      end
      if (waiting_r && i_cr_rvalid[lane]) begin
        lane_rvalid[lane][owner_r] = 1'b1;
      end
    end

    assign o_cr_valid[lane] = request_r;
    assign o_cr_addr[lane]  = addr_r;

`ifndef SYNTHESIS
    // Explicit copies stand in for $past, which the simulator mis-samples inside generate blocks.
    logic       held_r;
    code_addr_t held_addr_r;

    always_ff @(posedge i_clk) begin
      held_r      <= i_rst_n && request_r && !i_cr_ready[lane];
      held_addr_r <= addr_r;
    end

    property p_request_held;
      @(posedge i_clk) disable iff (!i_rst_n) held_r |-> request_r && (addr_r == held_addr_r);
    endproperty
    a_request_held :
    assert property (p_request_held);

    property p_data_expected;
      @(posedge i_clk) disable iff (!i_rst_n) i_cr_rvalid[lane] |-> waiting_r;
    endproperty
    a_data_expected :
    assert property (p_data_expected);
`endif
  end

  always_comb begin
    fetch_accept = '0;
    fetch_rvalid = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      fetch_accept = fetch_accept | lane_accept[lane];
      fetch_rvalid = fetch_rvalid | lane_rvalid[lane];
    end
  end

  for (genvar group = 0; group < GROUPS; group++) begin : g_pilot
    assign fetch_pilot[group] = group_lane[group] ? i_cr_rdata[1].pilot : i_cr_rdata[0].pilot;
  end

  // GENERATOR PLACEMENT
  mls_verify_jump u_jump (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (jump_valid),
      .i_taps     (jump_taps),
      .i_init     (jump_init),
      .i_length   (jump_length),
      .i_position (jump_position),
      .i_cell     (jump_cell),
      .o_accept   (jump_accept),
      .o_rsp_valid(jump_rsp_valid),
      .o_rsp_state(jump_rsp_state),
      .o_rsp_cell (jump_rsp_cell)
  );

  // STATE LOADS
  logic        [GROUP_W-1:0] load_pointer_r;
  logic        [GROUP_W-1:0] load_pick;
  logic                      load_valid_r;
  state_load_t               load_r;

  assign load_pick = pick_group(load_valid, load_pointer_r);

  always_comb begin
    load_grant = '0;
    if (|load_valid) begin
      load_grant[load_pick] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_pointer_r <= '0;
      load_valid_r   <= 1'b0;
    end else begin
      load_valid_r <= |load_valid;
      if (|load_valid) begin
        load_pointer_r <= load_pick + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (|load_valid) begin
      load_r <= load[load_pick];
    end
  end

  assign o_load_valid = load_valid_r;
  assign o_load       = load_r;

  // EVENTS
  logic   [GROUP_W-1:0] event_pointer_r;
  logic   [GROUP_W-1:0] event_pick;
  logic                 event_valid_r;
  event_t               event_r;
  logic                 event_take;
  event_t               picked_event;

  assign event_pick   = pick_group(event_valid, event_pointer_r);
  assign event_take   = (|event_valid) && (!event_valid_r || i_event_ready);
  assign picked_event = group_event[event_pick];

  // Reports of cleared pending handovers go out when no task has an event.
  logic   [CHANNELS-1:0] abort_report_r;
  logic                  report_take;
  logic   [ INDEX_W-1:0] report_index;
  event_t                report_event;

  always_comb begin
    report_index = '0;
    for (int channel = CHANNELS - 1; channel >= 0; channel--) begin
      if (abort_report_r[channel]) begin
        report_index = INDEX_W'(channel);
      end
    end
  end

  assign report_take = !(|event_valid) && (|abort_report_r) && (!event_valid_r || i_event_ready);

  always_comb begin
    report_event         = '0;
    report_event.code    = EV_HANDOVER_ABORT;
    report_event.channel = 8'(report_index);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      abort_report_r <= '0;
    end else begin
      if (report_take) begin
        abort_report_r[report_index] <= 1'b0;
      end
      if (abort_clears) begin
        abort_report_r[abort_index] <= 1'b1;
      end
    end
  end

  always_comb begin
    event_grant = '0;
    if (event_take) begin
      event_grant[event_pick] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      event_pointer_r <= '0;
      event_valid_r   <= 1'b0;
    end else begin
      if (event_take) begin
        event_pointer_r <= event_pick + 1'b1;
        event_valid_r   <= 1'b1;
      end else if (report_take) begin
        event_valid_r <= 1'b1;
      end else if (i_event_ready) begin
        event_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (event_take) begin
      event_r <= picked_event;
    end else if (report_take) begin
      event_r <= report_event;
    end
  end

  // END OF A HANDOVER
  // The report leaves with the last event of a handover, or with the event of
  // a pending handover that an abort cleared.
  logic          handover_end;
  logic          hend_valid_r;
  handover_end_t hend_r;

  assign handover_end = event_take && event_last[event_pick] &&
                        (group_kind[event_pick] == TASK_HANDOVER);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hend_valid_r <= 1'b0;
    end else begin
      hend_valid_r <= handover_end || report_take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (handover_end) begin
      hend_r.target <= group_channel[event_pick];
      hend_r.loaded <= group_loaded[event_pick];
    end else if (report_take) begin
      hend_r.target <= chan_t'(report_index);
      hend_r.loaded <= 1'b0;
    end
  end

  assign o_hend_valid = hend_valid_r;
  assign o_hend       = hend_r;

  // CODE OWNERSHIP
  logic [QUEUE_W-1:0] queue_entry;

  always_comb begin
    o_code_busy = channel_busy | req_pending_r | rerun_pending_r;
    if (pick_head_r) begin
      o_code_busy[INDEX_W'(head_r.channel)] = 1'b1;
    end
    if (pick_store_r) begin
      o_code_busy[pick_index_r] = 1'b1;
    end
    if (launch_r) begin
      o_code_busy[launch_index_r] = 1'b1;
    end
    for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
      queue_entry = queue_read_r + QUEUE_W'(entry);
      if (((QUEUE_W + 1)'(entry) < queue_level_r) && !queue_skip_r[queue_entry] &&
          (32'(queue_r[queue_entry].channel) < CHANNELS)) begin
        o_code_busy[INDEX_W'(queue_r[queue_entry].channel)] = 1'b1;
      end
    end
  end

  assign o_event_valid = event_valid_r;
  assign o_event       = event_r;

  // REGISTERS
  logic count_confirmed;
  logic count_rejected;
  logic count_found;
  logic count_failed;
  logic no_dwells;
  logic confirm_event;
  logic reacq_event;

  assign no_dwells = picked_event.flags[FLAG_UNSUPPORTED] || picked_event.flags[FLAG_BAD_SETTING];
  assign confirm_event = event_take && (picked_event.code == EV_CONFIRM);
  assign reacq_event = event_take && (picked_event.code == EV_REACQ_DONE);
  assign count_confirmed = confirm_event && picked_event.flags[FLAG_CONFIRMED];
  assign count_rejected = confirm_event && !picked_event.flags[FLAG_CONFIRMED] && !no_dwells;
  assign count_found = reacq_event && picked_event.flags[FLAG_CONFIRMED];
  assign count_failed = reacq_event && !picked_event.flags[FLAG_CONFIRMED];

  mls_verify_regs #(
      .CHANNELS(CHANNELS)
  ) u_regs (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_reg_req         (i_reg_req),
      .o_reg_rsp         (o_reg_rsp),
      .o_start_lead      (start_lead),
      .o_reacq           (reacq_cfg),
      .o_if_l1           (if_l1),
      .o_if_l2           (if_l2),
      .i_groups_busy     (group_busy),
      .i_queue_level     (2'(queue_level_r)),
      .i_req_pending     (req_pending_r),
      .i_req_handover    (req_handover_r),
      .i_count_confirmed (count_confirmed),
      .i_count_rejected  (count_rejected),
      .i_count_bad_dwells(event_take ? picked_event.args[0][11:8] : 4'd0),
      .i_count_skipped   (queue_pop && head_skip),
      .i_count_served    (served_r),
      .i_rerun_pending   (rerun_pending_r),
      .i_count_rerun     (2'(rerun_started_r) + 2'(rerun_request)),
      .i_count_found     (count_found),
      .i_count_failed    (count_failed)
  );

  logic unused_bits;
  assign unused_bits = ^{i_cand, i_cand_job, stored_estimate.channel, stored_estimate.phase};

  logic unused_state;
  always_comb begin
    unused_state = 1'b0;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      unused_state = unused_state ^ (^i_chan_state[channel]) ^ (^i_chan_cfg[channel]);
    end
  end

`ifndef SYNTHESIS
  property p_cand_held;
    @(posedge i_clk) disable iff (!i_rst_n) i_cand_valid && !o_cand_ready |=> i_cand_valid;
  endproperty
  a_cand_held :
  assert property (p_cand_held);

  property p_event_held;
    @(posedge i_clk) disable iff (!i_rst_n)
      o_event_valid && !i_event_ready |=> o_event_valid && $stable(
        o_event
    );
  endproperty
  a_event_held :
  assert property (p_event_held);

  property p_one_task_per_channel;
    @(posedge i_clk) disable iff (!i_rst_n)
      queue_pop && !head_skip |-> !channel_busy[INDEX_W'(head.channel)];
  endproperty
  a_one_task_per_channel :
  assert property (p_one_task_per_channel);

  property p_launch_channel_idle;
    @(posedge i_clk) disable iff (!i_rst_n)
      (|group_start) |-> !channel_busy[INDEX_W'(start_task.channel)] &&
                         !(|(group_busy & group_start));
  endproperty
  a_launch_channel_idle :
  assert property (p_launch_channel_idle);

  property p_estimate_of_channel;
    @(posedge i_clk) disable iff (!i_rst_n)
      launch_r && launch_request_r |-> (INDEX_W'(stored_estimate.channel) == launch_index_r);
  endproperty
  a_estimate_of_channel :
  assert property (p_estimate_of_channel);

  property p_request_has_group;
    @(posedge i_clk) disable iff (!i_rst_n) serve_request |-> group_free && !dispatch_pause;
  endproperty
  a_request_has_group :
  assert property (p_request_has_group);

  property p_rerun_stored;
    @(posedge i_clk) disable iff (!i_rst_n) serve_rerun |-> stored_r[rerun_index];
  endproperty
  a_rerun_stored :
  assert property (p_rerun_stored);

  property p_queue_bounded;
    @(posedge i_clk) disable iff (!i_rst_n) queue_level_r <= (QUEUE_W + 1)'(QUEUE_DEPTH);
  endproperty
  a_queue_bounded :
  assert property (p_queue_bounded);

  // One end report per handover task, given before its group goes idle.
  logic [GROUPS-1:0] report_owed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      report_owed_r <= '0;
    end else begin
      for (int group = 0; group < GROUPS; group++) begin
        if (group_start[group]) begin
          report_owed_r[group] <= (start_kind == TASK_HANDOVER);
        end else if (handover_end && (event_pick == GROUP_W'(group))) begin
          report_owed_r[group] <= 1'b0;
        end
      end
    end
  end

  property p_report_owed;
    @(posedge i_clk) disable iff (!i_rst_n) handover_end |-> report_owed_r[event_pick];
  endproperty
  a_report_owed :
  assert property (p_report_owed);

  property p_report_given;
    @(posedge i_clk) disable iff (!i_rst_n) ((report_owed_r & ~group_busy) == '0);
  endproperty
  a_report_given :
  assert property (p_report_given);

  property p_report_cleared_handover;
    @(posedge i_clk) disable iff (!i_rst_n) report_take |-> abort_report_r[report_index];
  endproperty
  a_report_cleared_handover :
  assert property (p_report_cleared_handover);

  property p_code_len_in_build;
    @(posedge i_clk) disable iff (!i_rst_n)
      queue_pop && !head_skip |-> (32'(i_chan_cfg[INDEX_W'(head.channel)].code_len) <= CODE_CHIPS);
  endproperty
  a_code_len_in_build :
  assert property (p_code_len_in_build);
`endif

endmodule

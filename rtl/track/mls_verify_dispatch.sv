// Verification dispatch: result queue, request and rerun flags, task stores and grants.
module mls_verify_dispatch
  import mls_pkg::*;
  import mls_verify_pkg::*;
#(
    parameter int unsigned CHANNELS   = 32,
    parameter int unsigned CODE_CHIPS = 10230
) (
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  chan_cfg_t   i_chan_cfg     [CHANNELS],
    input  reacq_cfg_t  i_reacq,
    input  logic        i_cand_valid,
    output logic        o_cand_ready,
    input  acq_result_t i_cand,
    input  acq_job_t    i_cand_job,
    input  logic        i_req_valid,
    input  task_e       i_req_kind,
    input  estimate_t   i_req,
    input  logic        i_abort_valid,
    input  chan_t       i_abort_channel,
    input  logic        i_rerun_valid,
    input  chan_t       i_rerun_channel,

    // GROUPS
    input logic [GROUPS-1:0] i_group_busy,
    input logic [CHANNELS-1:0] i_channel_busy,
    input logic i_group_free,
    input logic [GROUP_W-1:0] i_free_group,
    output logic [GROUPS-1:0] o_group_start,
    output confirm_task_t o_start_task,
    output task_e o_start_kind,
    output logic o_start_repeat,
    output stored_est_t o_estimate,
    output logic o_start_abort,  // stop the task started last cycle
    output logic [GROUP_W-1:0] o_start_abort_group,
    output logic o_abort_clears,  // the abort removed a pending handover
    output logic [CHANNELS-1:0] o_code_busy,

    // STATUS AND COUNTS
    output logic [         1:0] o_queue_level,
    output logic [CHANNELS-1:0] o_req_pending,
    output logic [CHANNELS-1:0] o_req_handover,
    output logic [CHANNELS-1:0] o_rerun_pending,
    output logic                o_count_skipped,
    output logic                o_count_served,
    output logic [         1:0] o_count_rerun
);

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
    incoming.id            = i_cand_job.id;
    incoming.channel       = i_cand_job.channel;
    incoming.band          = i_cand_job.band;
    incoming.signal_type   = i_cand_job.signal_type;
    incoming.half_bin_word = i_cand_job.half_bin_word;
    incoming.carr_word     = i_cand_job.carr_word;
    incoming.code_rate     = i_cand_job.code_rate;
    incoming.dwell         = i_cand_job.dwell;
    incoming.step          = i_cand_job.step;
    incoming.confirm_m     = i_cand_job.confirm_m;
    incoming.confirm_n     = i_cand_job.confirm_n;
    incoming.confirm_thr   = i_cand_job.confirm_thr;
    incoming.cl_chip       = i_cand_job.cl_chip;
    incoming.start         = i_cand.start;
    incoming.count         = i_cand.count;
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
  confirm_task_t                  stored_task;
  confirm_task_t                  request_task;

  assign dispatch_pause = pick_head_r || pick_store_r || launch_r;
  assign head_ready  = !dispatch_pause && (queue_level_r != '0) &&
                       (head_skip || (i_group_free && !i_channel_busy[INDEX_W'(head.channel)]));
  assign rerun_ready = dispatch_pause ? '0 : (i_group_free ? rerun_pending_r & ~i_channel_busy : '0);
  assign requests = {
    head_ready,
    rerun_ready,
    dispatch_pause ? '0 : (i_group_free ? req_pending_r & ~i_channel_busy : '0)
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
      pick_group_r    <= i_free_group;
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
    o_group_start = '0;
    if (pick_head_r) begin
      o_group_start[pick_group_r] = 1'b1;
    end
    if (launch_r) begin
      o_group_start[launch_group_r] = 1'b1;
    end
  end

  assign o_start_task   = !launch_r ? head_r : launch_request_r ? request_task : stored_task;
  assign o_start_kind   = launch_r ? launch_kind_r : TASK_CONFIRM;
  assign o_start_repeat = launch_r && launch_repeat_r;

  // REQUESTED TASK
  // A request takes its search settings from the registers and its signal and
  // band from the channel. A reacquisition of an L2C channel is searched on
  // CL, that of an E1 channel on E1C, and a handover on CM with two candidates.
  band_e   launch_band;
  signal_e launch_signal;
  logic    handover_e1;

  assign launch_band   = i_chan_cfg[launch_index_r].band;
  assign launch_signal = i_chan_cfg[launch_index_r].signal_type;
  assign handover_e1   = (launch_kind_r == TASK_HANDOVER) && (launch_signal == SIG_E1);

  always_comb begin
    request_task         = '0;
    request_task.channel = chan_t'(launch_index_r);
    request_task.band    = launch_band;
    if (launch_kind_r == TASK_HANDOVER) begin
      request_task.signal_type = ACQ_CM;
      request_task.dwell       = i_reacq.dwell_l2;
    end else if (launch_signal == SIG_L1C) begin
      request_task.signal_type = ACQ_PILOT;
      request_task.dwell       = i_reacq.dwell;
    end else if (launch_signal == SIG_E1) begin
      request_task.signal_type = ACQ_E1C;
      request_task.dwell       = i_reacq.dwell_e1;
    end else begin
      request_task.signal_type = ACQ_CL;
      request_task.dwell       = i_reacq.dwell_l2;
    end
    request_task.carr_word = o_estimate.carr_rate;
    request_task.code_rate = o_estimate.code_rate;
    request_task.step = 40'(i_reacq.step);
    // E1 has no handover, so a handover that names an E1 channel ends with a bad setting.
    request_task.confirm_m = handover_e1 ? '0 : i_reacq.m;
    request_task.confirm_n = i_reacq.n;
    request_task.confirm_thr = i_reacq.threshold;
    request_task.start = o_estimate.sample;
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
  logic                      req_store;
  logic                      store_write_r;
  logic        [INDEX_W-1:0] store_index_r;
  stored_est_t               store_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      store_write_r <= 1'b0;
    end else begin
      store_write_r <= req_store;
    end
  end

  always_ff @(posedge i_clk) begin
    if (req_store) begin
      store_index_r            <= INDEX_W'(i_req.channel);
      store_data_r.sample      <= i_req.sample;
      store_data_r.carr_cycles <= i_req.phase.carr_cycles;
      store_data_r.carr_frac   <= i_req.phase.carr_frac;
      store_data_r.carr_rate   <= i_req.phase.carr_rate;
      store_data_r.epoch       <= i_req.phase.epoch;
      store_data_r.chip        <= i_req.phase.chip;
      store_data_r.code_frac   <= i_req.phase.code_frac;
      store_data_r.code_rate   <= i_req.phase.code_rate;
      store_data_r.cl_count    <= i_req.phase.cl_count;
    end
  end

  mls_ram_1r1w #(
      .WORDS(CHANNELS),
      .WIDTH($bits(stored_est_t))
  ) u_estimate_store (
      .i_clk  (i_clk),
      .i_we   (i_rst_n && store_write_r),
      .i_waddr(store_index_r),
      .i_wdata(store_data_r),
      .i_re   (i_rst_n && pick_store_r && pick_request_r),
      .i_raddr(pick_index_r),
      .o_rdata(o_estimate)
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

  // An abort that meets a handover between its grant and its start is held
  // and given to the group in the task's first cycle, where it stops the task.
  logic               abort_caught;
  logic               start_abort_r;
  logic               started_r;
  logic [GROUP_W-1:0] started_group_r;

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

  // CODE OWNERSHIP
  logic [QUEUE_W-1:0] queue_entry;

  always_comb begin
    o_code_busy = i_channel_busy | req_pending_r | rerun_pending_r;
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


  assign o_start_abort       = started_r && start_abort_r;
  assign o_start_abort_group = started_group_r;
  assign o_abort_clears      = abort_clears;
  assign o_queue_level       = 2'(queue_level_r);
  assign o_req_pending       = req_pending_r;
  assign o_req_handover      = req_handover_r;
  assign o_rerun_pending     = rerun_pending_r;
  assign o_count_skipped     = queue_pop && head_skip;
  assign o_count_served      = served_r;
  assign o_count_rerun       = 2'(rerun_started_r) + 2'(rerun_request);

  logic unused_bits;
  assign unused_bits = ^{
    i_cand,
    i_cand_job,
    i_req.phase.chip_mod33,
    i_req.phase.sec_index,
    i_req.phase.cm_state,
    i_req.phase.cl_state
  };

  logic unused_cfg;
  always_comb begin
    unused_cfg = 1'b0;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      unused_cfg = unused_cfg ^ (^i_chan_cfg[channel]);
    end
  end

`ifndef SYNTHESIS
  property p_cand_held;
    @(posedge i_clk) disable iff (!i_rst_n) i_cand_valid && !o_cand_ready |=> i_cand_valid;
  endproperty
  a_cand_held :
  assert property (p_cand_held);

  property p_one_task_per_channel;
    @(posedge i_clk) disable iff (!i_rst_n)
      queue_pop && !head_skip |-> !i_channel_busy[INDEX_W'(head.channel)];
  endproperty
  a_one_task_per_channel :
  assert property (p_one_task_per_channel);

  property p_launch_channel_idle;
    @(posedge i_clk) disable iff (!i_rst_n)
      (|o_group_start) |-> !i_channel_busy[INDEX_W'(o_start_task.channel)] &&
                         !(|(i_group_busy & o_group_start));
  endproperty
  a_launch_channel_idle :
  assert property (p_launch_channel_idle);

  // The store holds no channel, so the check keeps its own record of the
  // channels that have an estimate written.
  logic [CHANNELS-1:0] estimate_written_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      estimate_written_r <= '0;
    end else if (store_write_r) begin
      estimate_written_r[store_index_r] <= 1'b1;
    end
  end

  property p_estimate_of_channel;
    @(posedge i_clk) disable iff (!i_rst_n)
      pick_store_r && pick_request_r |-> estimate_written_r[pick_index_r];
  endproperty
  a_estimate_of_channel :
  assert property (p_estimate_of_channel);

  property p_request_has_group;
    @(posedge i_clk) disable iff (!i_rst_n) serve_request |-> i_group_free && !dispatch_pause;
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

  property p_code_len_in_build;
    @(posedge i_clk) disable iff (!i_rst_n)
      queue_pop && !head_skip |-> (32'(i_chan_cfg[INDEX_W'(head.channel)].code_len) <= CODE_CHIPS);
  endproperty
  a_code_len_in_build :
  assert property (p_code_len_in_build);
`endif

endmodule

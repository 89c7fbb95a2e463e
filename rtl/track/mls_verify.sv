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
    input  logic                         i_cr_ok        [   LANES],
    output logic          [   SLOTS-1:0] o_reload_raise [   LANES],
    input  logic                         i_reload_done  [   LANES],
    input  logic          [  SLOT_W-1:0] i_reload_slot  [   LANES],
    input  logic                         i_reload_ok    [   LANES],
    output logic                         o_event_valid,
    input  logic                         i_event_ready,
    output event_t                       o_event
);

  localparam int unsigned LANE_CHANNELS = CHANNELS / LANES;
  localparam int unsigned INDEX_W = $clog2(CHANNELS);

  // ROUND ROBIN PICKS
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

  // DISPATCH
  logic          [  GROUPS-1:0] group_start;
  confirm_task_t                start_task;
  task_e                        start_kind;
  logic                         start_repeat;
  stored_est_t                  stored_estimate;
  reacq_cfg_t                   reacq_cfg;
  logic                         start_abort;
  logic          [ GROUP_W-1:0] start_abort_group;
  logic                         abort_clears;
  logic          [         1:0] queue_level;
  logic          [CHANNELS-1:0] req_pending;
  logic          [CHANNELS-1:0] req_handover;
  logic          [CHANNELS-1:0] rerun_pending;
  logic                         count_skipped;
  logic                         count_served;
  logic          [         1:0] count_rerun;

  mls_verify_dispatch #(
      .CHANNELS  (CHANNELS),
      .CODE_CHIPS(CODE_CHIPS)
  ) u_dispatch (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_chan_cfg         (i_chan_cfg),
      .i_reacq            (reacq_cfg),
      .i_cand_valid       (i_cand_valid),
      .o_cand_ready       (o_cand_ready),
      .i_cand             (i_cand),
      .i_cand_job         (i_cand_job),
      .i_req_valid        (i_req_valid),
      .i_req_kind         (i_req_kind),
      .i_req              (i_req),
      .i_abort_valid      (i_abort_valid),
      .i_abort_channel    (i_abort_channel),
      .i_rerun_valid      (i_rerun_valid),
      .i_rerun_channel    (i_rerun_channel),
      .i_group_busy       (group_busy),
      .i_channel_busy     (channel_busy),
      .i_group_free       (group_free),
      .i_free_group       (free_group),
      .o_group_start      (group_start),
      .o_start_task       (start_task),
      .o_start_kind       (start_kind),
      .o_start_repeat     (start_repeat),
      .o_estimate         (stored_estimate),
      .o_start_abort      (start_abort),
      .o_start_abort_group(start_abort_group),
      .o_abort_clears     (abort_clears),
      .o_code_busy        (o_code_busy),
      .o_queue_level      (queue_level),
      .o_req_pending      (req_pending),
      .o_req_handover     (req_handover),
      .o_rerun_pending    (rerun_pending),
      .o_count_skipped    (count_skipped),
      .o_count_served     (count_served),
      .o_count_rerun      (count_rerun)
  );

  for (genvar group = 0; group < GROUPS; group++) begin : g_select
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        group_select_r[group] <= '0;
      end else if (group_start[group]) begin
        group_select_r[group] <= CHANNELS'(1) << INDEX_W'(start_task.channel);
      end
    end
  end

  // SETTINGS
  logic         [      15:0] start_lead;

  // GROUPS
  group_ctl_t                group_ctl          [GROUPS];
  group_cache_t              group_cache        [GROUPS];
  logic         [GROUPS-1:0] group_result_valid;
  cell_result_t              pipe_result        [ PIPES];
  logic         [GROUPS-1:0] fetch_valid;
  logic         [WORD_W-1:0] fetch_word         [GROUPS];
  logic         [GROUPS-1:0] fetch_accept;
  logic         [GROUPS-1:0] fetch_rvalid;
  logic         [      31:0] fetch_pilot        [GROUPS];
  logic         [GROUPS-1:0] fetch_ok;
  logic         [GROUPS-1:0] reload_raise;
  logic         [GROUPS-1:0] reload_report;
  logic         [GROUPS-1:0] reload_ok;
  logic         [GROUPS-1:0] load_valid;
  state_load_t               load               [GROUPS];
  logic         [GROUPS-1:0] load_grant;
  logic         [GROUPS-1:0] event_valid;
  event_t                    group_event        [GROUPS];
  logic         [GROUPS-1:0] event_last;
  logic         [GROUPS-1:0] group_loaded;
  logic         [GROUPS-1:0] event_grant;
  task_e                     group_kind         [GROUPS];
  logic         [GROUPS-1:0] group_abort;
  logic         [GROUPS-1:0] jump_valid;
  logic         [      31:0] jump_taps          [GROUPS];
  logic         [      31:0] jump_init          [GROUPS];
  logic         [      19:0] jump_length        [GROUPS];
  logic         [      19:0] jump_position      [GROUPS];
  logic         [CELL_W-1:0] jump_cell          [GROUPS];
  logic         [GROUPS-1:0] jump_accept;
  logic         [GROUPS-1:0] jump_rsp_valid;
  logic         [      31:0] jump_rsp_state;
  logic         [CELL_W-1:0] jump_rsp_cell;
  logic         [      31:0] if_l1;
  logic         [      31:0] if_l2;

  // A handover that an abort met between its grant and its start is stopped
  // in its first cycle.
  for (genvar group = 0; group < GROUPS; group++) begin : g_abort
    assign group_abort[group] = (i_abort_valid && group_busy[group] &&
                                 (group_kind[group] == TASK_HANDOVER) &&
                                 (group_channel[group] == i_abort_channel)) ||
                                (start_abort && (start_abort_group == GROUP_W'(group)));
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
        .i_fetch_ok      (fetch_ok[group]),
        .o_reload_raise  (reload_raise[group]),
        .i_reload_report (reload_report[group]),
        .i_reload_ok     (reload_ok[group]),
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
    assign fetch_ok[group]    = group_lane[group] ? i_cr_ok[1] : i_cr_ok[0];
  end

  // CODE RELOADS
  for (genvar group = 0; group < GROUPS; group++) begin : g_reload
    logic lane;

    assign lane = group_lane[group];
    assign reload_report[group] = i_reload_done[lane] &&
                                  (i_reload_slot[lane] == group_addr[group].slot);
    assign reload_ok[group] = i_reload_ok[lane];
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      o_reload_raise[lane] = '0;
    end
    for (int group = 0; group < GROUPS; group++) begin
      if (reload_raise[group]) begin
        o_reload_raise[group_lane[group]][group_addr[group].slot] = 1'b1;
      end
    end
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
  logic   [ INDEX_W-1:0] abort_index;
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

  assign abort_index = INDEX_W'(i_abort_channel);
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

  assign o_hend_valid  = hend_valid_r;
  assign o_hend        = hend_r;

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
  assign count_rejected = confirm_event && !picked_event.flags[FLAG_CONFIRMED] && !no_dwells &&
                          !picked_event.args[0][ARG_CODE_FAULT];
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
      .i_queue_level     (queue_level),
      .i_req_pending     (req_pending),
      .i_req_handover    (req_handover),
      .i_count_confirmed (count_confirmed),
      .i_count_rejected  (count_rejected),
      .i_count_bad_dwells(event_take ? picked_event.args[0][11:8] : 4'd0),
      .i_count_skipped   (count_skipped),
      .i_count_served    (count_served),
      .i_rerun_pending   (rerun_pending),
      .i_count_rerun     (count_rerun),
      .i_count_found     (count_found),
      .i_count_failed    (count_failed)
  );

  logic unused_state;
  always_comb begin
    unused_state = start_repeat;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      unused_state = unused_state ^ (^i_chan_state[channel]) ^ (^i_chan_cfg[channel]);
    end
  end

`ifndef SYNTHESIS
  property p_event_held;
    @(posedge i_clk) disable iff (!i_rst_n)
      o_event_valid && !i_event_ready |=> o_event_valid && $stable(
        o_event
    );
  endproperty
  a_event_held :
  assert property (p_event_held);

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

  // Two groups never hold one channel, so no two raise the same slot.
  logic [SLOTS-1:0] raise_seen   [LANES];
  logic             raise_unique;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      raise_seen[lane] = '0;
    end
    raise_unique = 1'b1;
    for (int group = 0; group < GROUPS; group++) begin
      if (reload_raise[group]) begin
        if (raise_seen[group_lane[group]][group_addr[group].slot]) begin
          raise_unique = 1'b0;
        end
        raise_seen[group_lane[group]][group_addr[group].slot] = 1'b1;
      end
    end
  end

  property p_one_raise_per_slot;
    @(posedge i_clk) disable iff (!i_rst_n) raise_unique;
  endproperty
  a_one_raise_per_slot :
  assert property (p_one_raise_per_slot);

  property p_report_cleared_handover;
    @(posedge i_clk) disable iff (!i_rst_n) report_take |-> abort_report_r[report_index];
  endproperty
  a_report_cleared_handover :
  assert property (p_report_cleared_handover);

`endif

endmodule

// Loop and lock engine: dump intake, program sequencer and update posting.
module mls_loop
  import mls_pkg::*;
  import mls_loop_pkg::*;
#(
    parameter int unsigned CHANNELS   = 32,
    parameter int unsigned CODE_CHIPS = 10230
) (
    input logic                    i_clk,
    input logic                    i_rst_n,
    input stime_t                  i_time,
    input logic      [FRAME_W-1:0] i_frame_cycle,
    input glb_cfg_t                i_glb_cfg,
    input chan_cfg_t               i_chan_cfg   [CHANNELS],

    // REGISTER WINDOW
    input  reg_req_t i_reg_req,
    output reg_rsp_t o_reg_rsp,

    // LANE DUMP FIFOS
    input  logic  i_dump_valid[LANES],
    output logic  o_dump_pop  [LANES],
    input  dump_t i_dump      [LANES],

    // PENDING UPDATES
    output logic                      o_upd_valid   [LANES],
    output logic         [SLOT_W-1:0] o_upd_slot    [LANES],
    output pend_update_t              o_upd         [LANES],
    input  logic                      i_upd_late    [LANES],
    input  logic                      i_load_refused[LANES],
    input  logic                      i_load_applied[LANES],
    input  logic         [SLOT_W-1:0] i_late_slot   [LANES],

    // SECONDARY TABLE READS
    output logic       o_cr_valid [LANES],
    input  logic       i_cr_ready [LANES],
    output code_addr_t o_cr_addr  [LANES],
    input  logic       i_cr_rvalid[LANES],
    input  code_word_t i_cr_rdata [LANES],

    // CODE RELOADS
    input logic              i_reload_done[LANES],
    input logic [SLOT_W-1:0] i_reload_slot[LANES],
    input logic              i_reload_ok  [LANES],

    // COMMANDS
    input logic      i_cmd_valid,
    input chan_cmd_t i_cmd,

    // VERIFICATION
    output logic          o_vreq_valid,
    output task_e         o_vreq_kind,
    output estimate_t     o_vreq,
    output logic          o_vabort_valid,
    output chan_t         o_vabort_channel,
    output logic          o_vrerun_valid,
    output chan_t         o_vrerun_channel,
    input  logic          i_vload_valid,
    input  state_load_t   i_vload,
    input  logic          i_hend_valid,
    input  handover_end_t i_hend,

    // RECORDS AND EVENTS
    output logic      o_corr_valid,
    input  logic      i_corr_ready,
    output corr_rec_t o_corr,
    output logic      o_event_valid,
    input  logic      i_event_ready,
    output event_t    o_event,

    // STATUS
    output chan_state_e        o_chan_state    [CHANNELS],
    output logic        [31:0] o_update_latency
);

  localparam int unsigned LANE_CHANNELS = CHANNELS / LANES;
  localparam int unsigned DUMP_HEAD_DELAY = 6;  // slot cycle to FIFO head
  localparam int unsigned LANE0_LAST_HEAD = LANE_CHANNELS - 1 + DUMP_HEAD_DELAY;
  localparam int unsigned WORD_W = $bits(loop_word_t);
  localparam int unsigned INDEX_W = (CHANNELS > 1) ? $clog2(CHANNELS) : 1;
  localparam int unsigned CMD_DEPTH = 4;
  localparam int unsigned VLOAD_DEPTH = 2;
  localparam int unsigned REPORT_DEPTH = 4;
  localparam int unsigned CODE_WORDS = (CODE_CHIPS + CODE_WORD_CHIPS - 1) / CODE_WORD_CHIPS;

  // REGISTER WINDOW
  loop_profile_t                  profile        [PROFILES];
  lock_cfg_t                      lock_cfg;
  recover_cfg_t                   recover_cfg;
  logic          [          31:0] event_drops;
  logic          [          31:0] cmd_drops_r;
  logic          [          31:0] reruns;
  logic          [MISMATCH_W-1:0] sync_mismatch;
  logic          [ RECOVER_W-1:0] handover_retry;

  mls_loop_regs u_regs (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_reg_req       (i_reg_req),
      .o_reg_rsp       (o_reg_rsp),
      .i_event_drops   (event_drops),
      .i_cmd_drops     (cmd_drops_r),
      .i_reruns        (reruns),
      .o_profile       (profile),
      .o_lock_cfg      (lock_cfg),
      .o_recover_cfg   (recover_cfg),
      .o_sync_mismatch (sync_mismatch),
      .o_handover_retry(handover_retry)
  );

  // COMMAND AND LOAD QUEUES
  logic        cmd_valid;
  chan_cmd_t   cmd;
  logic        cmd_pop;
  logic        cmd_drop;
  logic        vload_valid;
  state_load_t vload;
  logic        vload_pop;
  logic        vload_drop;

  mls_loop_queue #(
      .DEPTH  (CMD_DEPTH),
      .ENTRY_T(chan_cmd_t)
  ) u_cmd_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_cmd_valid && ((i_cmd.op == CMD_START) || (i_cmd.op == CMD_STOP))),
      .i_entry(i_cmd),
      .i_pop  (cmd_pop),
      .o_valid(cmd_valid),
      .o_entry(cmd),
      .o_drop (cmd_drop)
  );

  mls_loop_queue #(
      .DEPTH  (VLOAD_DEPTH),
      .ENTRY_T(state_load_t)
  ) u_vload_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_vload_valid),
      .i_entry(i_vload),
      .i_pop  (vload_pop),
      .o_valid(vload_valid),
      .o_entry(vload),
      .o_drop (vload_drop)
  );

  // RELOAD REPORTS
  // The DMA runs one reload at a time, so at most one lane reports in a cycle.
  logic           report_valid;
  reload_report_t report;
  logic           report_pop;
  logic           report_drop;
  reload_report_t report_in;

  always_comb begin
    report_in.channel = i_reload_done[1] ? chan_t'(LANE_CHANNELS + 32'(i_reload_slot[1]))
                                         : chan_t'(i_reload_slot[0]);
    report_in.ok = i_reload_done[1] ? i_reload_ok[1] : i_reload_ok[0];
    report_in.sample = i_time;
  end

  mls_loop_queue #(
      .DEPTH  (REPORT_DEPTH),
      .ENTRY_T(reload_report_t)
  ) u_report_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_reload_done[0] || i_reload_done[1]),
      .i_entry(report_in),
      .i_pop  (report_pop),
      .o_valid(report_valid),
      .o_entry(report),
      .o_drop (report_drop)
  );

  // SEQUENCER STATE
  logic                         busy_r;
  logic          [  STEP_W-1:0] step_r;
  dump_t                        dump_r;
  loop_profile_t                chan_profile_r;
  logic          [        31:0] head_start_r;
  logic          [        31:0] cycle_r;
  logic          [        31:0] latency_r;
  logic                         applied_any;
  logic                         applied_run_r;  // second cycle of an applied-report program
  chan_t                        applied_channel_r;
  logic          [CHANNELS-1:0] posted_r;  // load posted, its lane report still to come
  logic          [CHANNELS-1:0] posted_reacq_r;
  posted_load_t                 posted_load;

  // DUMP INTAKE
  logic                         head_seen_r                                                 [LANES];
  logic          [        31:0] head_time_r                                                 [LANES];
  logic                         take_dump;
  logic                         take_lane;
  logic                         hold_lane1;
  logic                         lane1_ready;
  logic                         start_cmd;
  logic                         start_report;
  logic                         start_vload;
  logic                         start_applied;
  logic                         seq_free;
  logic                         error_free;

  // Lane 0 can still deliver a dump of the current sample until its last populated slot has
  // reached the FIFO head, so a lane 1 dump of that sample waits for that cycle.
  assign hold_lane1 = !i_dump_valid[0] && (i_dump[1].sample == i_time)
                   && (32'(i_frame_cycle) < LANE0_LAST_HEAD);

  always_comb begin
    if (i_dump_valid[0] && i_dump_valid[1]) begin
      take_lane = (i_dump[1].sample < i_dump[0].sample);
    end else begin
      take_lane = !i_dump_valid[0];
    end
    lane1_ready = i_dump_valid[1] && !hold_lane1;
    seq_free = !busy_r && !applied_run_r;
    start_cmd = seq_free && cmd_valid;
    start_report = seq_free && !cmd_valid && report_valid && error_free;
    start_applied = seq_free && !cmd_valid && !report_valid && applied_any;
    start_vload = seq_free && !cmd_valid && !report_valid && !applied_any && vload_valid;
    take_dump    = seq_free && !cmd_valid && !report_valid && !applied_any && !vload_valid
                && (i_dump_valid[0] || lane1_ready);
    cmd_pop = start_cmd;
    report_pop = start_report;
    vload_pop = start_vload;
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_intake
    assign o_dump_pop[lane] = take_dump && (take_lane == 1'(lane));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        head_seen_r[lane] <= 1'b0;
        head_time_r[lane] <= '0;
      end else if (o_dump_pop[lane]) begin
        head_seen_r[lane] <= 1'b0;
      end else if (i_dump_valid[lane] && !head_seen_r[lane]) begin
        head_seen_r[lane] <= 1'b1;
        head_time_r[lane] <= cycle_r;
      end
    end
  end

  // CHANNEL STATE RAM
  logic                     ram_en;
  logic                     ram_we;
  logic       [INDEX_W-1:0] ram_addr;
  loop_word_t               ram_wdata;
  loop_word_t               word;

  mls_ram_1p #(
      .WORDS(CHANNELS),
      .WIDTH(WORD_W)
  ) u_state_ram (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .o_rdata(word)
  );

  sync_word_t   sync_wdata;
  sync_word_t   sync_word;
  sync_word_t   sync_commit_word;
  sync_result_t sync_result;
  logic         ev_sync;

  mls_ram_1p #(
      .WORDS(CHANNELS),
      .WIDTH($bits(sync_word_t))
  ) u_sync_ram (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(sync_wdata),
      .o_rdata(sync_word)
  );

  // CHANNEL STATE MACHINE
  logic                        fsm_eval;
  logic                        fsm_good;
  logic                        fsm_fault;
  logic                        fsm_error;
  logic                        fsm_set;
  chan_t                       fsm_set_channel;
  chan_state_e                 fsm_set_state;
  logic                        fsm_set_keep;
  chan_state_e                 cur_state;
  chan_state_e                 next_state;
  logic        [  COUNT_W-1:0] next_count;
  logic        [RECOVER_W-1:0] next_state_dumps;
  logic        [  COUNT_W-1:0] next_bump_early;
  logic        [  COUNT_W-1:0] next_bump_late;
  logic                        code_step;
  logic signed [          7:0] step_sixteenths;
  logic                        ve_above;
  logic                        vl_above;
  logic                        post_update;
  logic                        set_rates;
  logic                        slip;
  logic                        ev_track;
  logic                        ev_loss;
  logic                        ev_lost;
  logic        [  COUNT_W-1:0] attempts;
  logic                        request;
  logic signed [         15:0] pli;
  logic        [         31:0] envelope;
  logic signed [         31:0] pll;

  mls_loop_fsm #(
      .CHANNELS(CHANNELS)
  ) u_fsm (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_eval            (fsm_eval),
      .i_channel         (dump_r.channel),
      .i_good            (fsm_good),
      .i_fault           (fsm_fault),
      .i_error           (fsm_error),
      .i_pli             (pli),
      .i_envelope        (envelope),
      .i_pll             (pll),
      .i_count           (word.lock_count),
      .i_state_dumps     (word.state_dumps),
      .i_ve_above        (ve_above),
      .i_vl_above        (vl_above),
      .i_bump_early      (word.bump_early),
      .i_bump_late       (word.bump_late),
      .i_cfg             (lock_cfg),
      .i_recover         (recover_cfg),
      .o_state           (cur_state),
      .o_next_state      (next_state),
      .o_next_count      (next_count),
      .o_next_state_dumps(next_state_dumps),
      .o_next_bump_early (next_bump_early),
      .o_next_bump_late  (next_bump_late),
      .o_step            (code_step),
      .o_step_sixteenths (step_sixteenths),
      .o_post            (post_update),
      .o_set_rates       (set_rates),
      .o_slip            (slip),
      .o_ev_track        (ev_track),
      .o_ev_loss         (ev_loss),
      .o_ev_lost         (ev_lost),
      .o_attempts        (attempts),
      .o_request         (request),
      .i_set             (fsm_set),
      .i_set_channel     (fsm_set_channel),
      .i_set_state       (fsm_set_state),
      .i_set_keep        (fsm_set_keep),
      .o_chan_state      (o_chan_state)
  );

  // PROGRAM
  logic signed [         31:0] fll;
  logic signed [         31:0] dll;
  logic signed [         31:0] freq;
  logic signed [         31:0] accel;
  logic signed [         31:0] code_int;
  logic signed [         31:0] carr_rate;
  logic signed [         31:0] code_rate;
  logic        [SUM_MAG_W-1:0] sum_mag;
  logic        [         63:0] sum_pow;
  logic        [         15:0] cn0_calc;

  mls_loop_program u_program (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_busy      (busy_r),
      .i_step      (step_r),
      .i_dump      (dump_r),
      .i_word      (word),
      .i_profile   (chan_profile_r),
      .i_cn0_log2  (lock_cfg.cn0_log2),
      .i_cn0_offset(lock_cfg.cn0_offset),
      .o_pll       (pll),
      .o_fll       (fll),
      .o_dll       (dll),
      .o_envelope  (envelope),
      .o_pli       (pli),
      .o_freq      (freq),
      .o_accel     (accel),
      .o_code_int  (code_int),
      .o_carr_rate (carr_rate),
      .o_code_rate (code_rate),
      .o_sum_mag   (sum_mag),
      .o_sum_pow   (sum_pow),
      .o_cn0       (cn0_calc),
      .o_ve_above  (ve_above),
      .o_vl_above  (vl_above)
  );

  // DISCARD RULE
  logic [31:0] integration_start;
  logic discard;
  logic idle_drop;
  logic posted_drop;
  logic first_step;
  logic decide_step;
  logic last_step;

  always_comb begin
    first_step = busy_r && (step_r == STEP_W'(0));
    decide_step = busy_r && (step_r == STEP_W'(S_DECIDE));
    last_step = busy_r && (step_r == STEP_W'(S_COMMIT));
    integration_start = word.prev_sample[31:0] + 1'b1;
    idle_drop = (cur_state == ST_IDLE) || (cur_state == ST_ERROR);
    posted_drop       = posted_r[INDEX_W'(dump_r.channel)]
                     && ((cur_state == ST_PULL_IN) || (cur_state == ST_TRACK) || (cur_state == ST_COAST));
    discard = idle_drop || posted_drop || (word.load_pending && (dump_r.sample < word.load_sample));
  end

  // COMMIT
  logic               commit;
  logic               window_end;
  logic        [ 8:0] cn0_count_inc;
  logic               rates_now;
  loop_word_t         commit_word;
  loop_word_t         load_word;
  loop_word_t         skip_word;
  chan_phase_t        load_phase;
  chan_t              load_channel;
  stime_t             load_apply;
  logic        [15:0] cn0_now;
  stime_t             dump_apply;

  always_comb begin
    commit                   = last_step;
    fsm_eval                 = commit;
    fsm_good                 = !dump_r.bad && !dump_r.parity && !dump_r.reload;
    fsm_fault                = dump_r.bad && !dump_r.parity && !dump_r.reload;
    cn0_count_inc            = 9'(word.cn0_count) + 9'd1;
    window_end               = fsm_good && (cn0_count_inc >= (9'd1 << lock_cfg.cn0_log2));
    rates_now                = post_update && set_rates;
    cn0_now                  = window_end ? cn0_calc : word.cn0;
    dump_apply               = dump_r.sample + stime_t'(i_glb_cfg.update_delay);

    commit_word              = word;
    commit_word.load_pending = 1'b0;
    commit_word.prev_sample  = dump_r.sample;
    commit_word.prev_valid   = fsm_good;
    commit_word.lock_count   = next_count;
    commit_word.state_dumps  = next_state_dumps;
    commit_word.bump_early   = next_bump_early;
    commit_word.bump_late    = next_bump_late;
    if (fsm_good) begin
      commit_word.prev_angle = pll;
      if (window_end) begin
        commit_word.cn0_count = '0;
        commit_word.sum_mag   = '0;
        commit_word.sum_pow   = '0;
        commit_word.cn0       = cn0_calc;
      end else begin
        commit_word.cn0_count = cn0_count_inc[COUNT_W-1:0];
        commit_word.sum_mag   = sum_mag;
        commit_word.sum_pow   = sum_pow;
      end
    end
    if (rates_now) begin
      commit_word.carr_freq = freq;
      commit_word.code_int  = code_int;
      if (chan_profile_r.third_order) begin
        commit_word.carr_accel = accel;
      end
    end

    skip_word             = word;
    skip_word.prev_sample = dump_r.sample;

    if (start_cmd) begin
      load_phase   = cmd.phase;
      load_channel = cmd.channel;
      load_apply   = cmd.stamp + stime_t'(i_glb_cfg.update_delay);
    end else begin
      load_phase   = vload.phase;
      load_channel = vload.channel;
      load_apply   = vload.apply;
    end

    load_word              = '0;
    load_word.load_pending = 1'b1;
    load_word.load_sample  = posted_load.apply;
    load_word.prev_sample  = posted_load.apply - 1'b1;
    load_word.carr_freq    = posted_load.carr_rate;
    load_word.carr_base    = posted_load.carr_rate;
    load_word.code_base    = posted_load.code_rate;
  end

  // ADMISSION
  // A start or state load for a channel in ERROR, a handover load whose handover was aborted
  // or never requested, and a reacquisition load for a channel that has left REACQ are popped and
  // dropped.
  logic cmd_run;
  logic vload_run;
  logic report_error;
  logic report_arm;
  logic cmd_refused;
  logic vload_refused;
  logic report_ignored;
  logic start_load;
  logic stop_run;
  logic handover_mark  [CHANNELS];

  always_comb begin
    cmd_refused = (cmd.op == CMD_START) && (o_chan_state[INDEX_W'(cmd.channel)] == ST_ERROR);
    vload_refused  = (o_chan_state[INDEX_W'(vload.channel)] == ST_ERROR)
                  || ((vload.kind == TASK_HANDOVER) && !handover_mark[INDEX_W'(vload.channel)])
                  || ((vload.kind == TASK_REACQ) && (o_chan_state[INDEX_W'(vload.channel)] != ST_REACQ));
    report_ignored = (o_chan_state[INDEX_W'(report.channel)] == ST_IDLE)
                  || (o_chan_state[INDEX_W'(report.channel)] == ST_ERROR);
    cmd_run = start_cmd && !cmd_refused;
    vload_run = start_vload && !vload_refused;
    report_error = start_report && !report_ignored && !report.ok;
    report_arm = start_report && !report_ignored && report.ok;
  end

  // POSTED LOADS
  // A served load changes nothing in the engine until its lane reports it applied, so a refused
  // load leaves the channel as it was and the re-run of its task meets the same admission.
  logic         [CHANNELS-1:0] applied_r;
  logic         [CHANNELS-1:0] applied_set;
  logic         [CHANNELS-1:0] refused_set;
  logic         [ INDEX_W-1:0] applied_pick;
  posted_load_t                posted_wdata;
  logic                        post_clear;
  logic         [ INDEX_W-1:0] post_clear_channel;

  always_comb begin
    posted_wdata.apply     = load_apply;
    posted_wdata.carr_rate = load_phase.carr_rate;
    posted_wdata.code_rate = load_phase.code_rate;
    applied_set            = '0;
    refused_set            = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (i_load_applied[lane]) begin
        applied_set[lane*LANE_CHANNELS+32'(i_late_slot[lane])] = 1'b1;
      end
      if (i_load_refused[lane]) begin
        refused_set[lane*LANE_CHANNELS+32'(i_late_slot[lane])] = 1'b1;
      end
    end
    applied_any  = (applied_r != '0);
    applied_pick = '0;
    for (int c = CHANNELS - 1; c >= 0; c--) begin
      if (applied_r[c]) begin
        applied_pick = INDEX_W'(c);
      end
    end

    // Any other post for the channel replaces its load in the lane.
    post_clear = report_error || stop_run || (commit && post_update);
    if (report_error) begin
      post_clear_channel = INDEX_W'(report.channel);
    end else if (stop_run) begin
      post_clear_channel = INDEX_W'(cmd.channel);
    end else begin
      post_clear_channel = INDEX_W'(dump_r.channel);
    end
  end

  mls_ram_1r1w #(
      .WORDS(CHANNELS),
      .WIDTH($bits(posted_load_t))
  ) u_posted_loads (
      .i_clk  (i_clk),
      .i_we   (i_rst_n && start_load),
      .i_waddr(INDEX_W'(load_channel)),
      .i_wdata(posted_wdata),
      .i_re   (i_rst_n && start_applied),
      .i_raddr(applied_pick),
      .o_rdata(posted_load)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      posted_r          <= '0;
      posted_reacq_r    <= '0;
      applied_r         <= '0;
      applied_run_r     <= 1'b0;
      applied_channel_r <= '0;
    end else begin
      applied_run_r <= start_applied;
      if (start_applied) begin
        applied_channel_r <= chan_t'(applied_pick);
      end
      posted_r <= posted_r & ~refused_set;
      applied_r <= (applied_r | (applied_set & posted_r & ~refused_set))
                 & ~(start_applied ? (CHANNELS'(1) << applied_pick) : '0);
      if (applied_run_r) begin
        posted_r[INDEX_W'(applied_channel_r)] <= 1'b0;
      end
      if (post_clear) begin
        posted_r[post_clear_channel]  <= 1'b0;
        applied_r[post_clear_channel] <= 1'b0;
      end
      if (start_load) begin
        posted_r[INDEX_W'(load_channel)]       <= 1'b1;
        posted_reacq_r[INDEX_W'(load_channel)] <= vload_run && (vload.kind == TASK_REACQ);
      end
    end
  end

  // RAM PORT
  logic skip_write;

  always_comb begin
    start_load = (cmd_run && (cmd.op == CMD_START)) || vload_run;
    skip_write = decide_step && discard && !idle_drop;
    ram_en     = i_rst_n && (first_step || applied_run_r || skip_write || commit);
    ram_we     = applied_run_r || skip_write || commit;
    ram_addr   = INDEX_W'(applied_run_r ? applied_channel_r : dump_r.channel);
    if (applied_run_r) begin
      ram_wdata  = load_word;
      sync_wdata = '0;
    end else if (skip_write) begin
      ram_wdata  = skip_word;
      sync_wdata = sync_word;
    end else begin
      ram_wdata  = commit_word;
      sync_wdata = sync_commit_word;
    end
    stop_run = cmd_run && (cmd.op == CMD_STOP);
    fsm_set  = stop_run || applied_run_r || report_error;
    if (report_error) begin
      fsm_set_channel = report.channel;
      fsm_set_state   = ST_ERROR;
    end else if (applied_run_r) begin
      fsm_set_channel = applied_channel_r;
      fsm_set_state   = ST_PULL_IN;
    end else begin
      fsm_set_channel = cmd.channel;
      fsm_set_state   = ST_IDLE;
    end
    fsm_set_keep = applied_run_r && posted_reacq_r[INDEX_W'(applied_channel_r)];
  end

  // PARITY AFTER A RELOAD
  // The check compares the low 32 bits of the samples, which holds while a channel dumps at
  // least once every 2^31 samples.
  logic [CHANNELS-1:0] armed_r;
  logic [        31:0] reload_sample;
  logic                reload_after;
  logic                parity_fault;

  mls_ram_1r1w #(
      .WORDS(CHANNELS),
      .WIDTH(32)
  ) u_reload_samples (
      .i_clk  (i_clk),
      .i_we   (i_rst_n && report_arm),
      .i_waddr(INDEX_W'(report.channel)),
      .i_wdata(report.sample[31:0]),
      .i_re   (i_rst_n && first_step),
      .i_raddr(INDEX_W'(dump_r.channel)),
      .o_rdata(reload_sample)
  );

  always_comb begin
    reload_after = $signed(integration_start - reload_sample) > $signed(32'(RELOAD_GUARD));
    parity_fault = armed_r[INDEX_W'(dump_r.channel)] && reload_after && dump_r.parity;
    fsm_error    = commit && parity_fault;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      armed_r <= '0;
    end else if (report_arm) begin
      armed_r[INDEX_W'(report.channel)] <= 1'b1;
    end else if (fsm_set) begin
      armed_r[INDEX_W'(fsm_set_channel)] <= 1'b0;
    end else if (commit && reload_after) begin
      armed_r[INDEX_W'(dump_r.channel)] <= 1'b0;
    end
  end

  // SEQUENCER
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r       <= 1'b0;
      step_r       <= '0;
      head_start_r <= '0;
    end else if (take_dump) begin
      busy_r       <= 1'b1;
      step_r       <= '0;
      head_start_r <= head_seen_r[take_lane] ? head_time_r[take_lane] : cycle_r;
    end else if (busy_r) begin
      if ((decide_step && discard) || last_step) begin
        busy_r <= 1'b0;
      end else begin
        step_r <= step_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take_dump) begin
      dump_r <= i_dump[take_lane];
      chan_profile_r <= profile[i_chan_cfg[INDEX_W'(i_dump[take_lane].channel)].profile];
    end
  end

  // UPDATE POSTING
  logic         post_valid;
  chan_t        post_channel;
  pend_update_t post;

  always_comb begin
    post_valid   = 1'b0;
    post_channel = dump_r.channel;
    post         = '0;
    if (report_error) begin
      post_valid        = 1'b1;
      post_channel      = report.channel;
      post.apply        = report.sample + stime_t'(i_glb_cfg.update_delay);
      post.status.state = ST_ERROR;
    end else if (cmd_run || vload_run) begin
      post_valid   = 1'b1;
      post_channel = load_channel;
      post.apply   = load_apply;
      if (start_load) begin
        post.set_rates    = 1'b1;
        post.carr_rate    = load_phase.carr_rate;
        post.code_rate    = load_phase.code_rate;
        post.load         = 1'b1;
        post.phase        = load_phase;
        post.status.state = ST_PULL_IN;
      end else begin
        post.status.state = ST_IDLE;
      end
    end else if (commit && post_update) begin
      post_valid             = 1'b1;
      post.apply             = dump_apply;
      post.set_rates         = set_rates;
      post.carr_rate         = set_rates ? carr_rate : '0;
      post.code_rate         = set_rates ? code_rate : '0;
      post.step              = code_step;
      post.step_sixteenths   = step_sixteenths;
      post.status.state      = next_state;
      post.status.slip       = slip;
      post.status.sync       = sync_commit_word.sync;
      post.status.sec_invert = sync_commit_word.sec_invert;
      // The lane takes the shift only from the update that raises its sync bit, and a later post
      // replaces an unapplied one, so the shift goes out until the dumps show sync.
      if (sync_commit_word.sync && !dump_r.status.sync) begin
        post.phase.sec_index = sync_commit_word.sec_shift;
      end
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_post
    logic                      upd_valid_r;
    logic         [SLOT_W-1:0] upd_slot_r;
    pend_update_t              upd_r;
    logic                      in_lane;

    assign in_lane = ((32'(post_channel) >= LANE_CHANNELS) == (lane == 1));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        upd_valid_r <= 1'b0;
      end else begin
        upd_valid_r <= post_valid && in_lane;
      end
    end

    always_ff @(posedge i_clk) begin
      if (post_valid && in_lane) begin
        upd_slot_r <= SLOT_W'(32'(post_channel) - ((lane == 1) ? LANE_CHANNELS : 0));
        upd_r      <= post;
      end
    end

    assign o_upd_valid[lane] = upd_valid_r;
    assign o_upd_slot[lane]  = upd_slot_r;
    assign o_upd[lane]       = upd_r;
  end

  // LATENCY
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycle_r   <= '0;
      latency_r <= '0;
    end else begin
      cycle_r <= cycle_r + 1'b1;
      if (commit && post_update && ((cycle_r - head_start_r + 1'b1) > latency_r)) begin
        latency_r <= cycle_r - head_start_r + 1'b1;
      end
    end
  end

  assign o_update_latency = latency_r;

  // CORRELATOR RECORD
  logic      corr_valid_r;
  corr_rec_t corr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      corr_valid_r <= 1'b0;
    end else begin
      corr_valid_r <= commit;
    end
  end

  always_ff @(posedge i_clk) begin
    if (commit) begin
      corr_r           <= '0;
      corr_r[0][7:0]   <= REC_CORR;
      corr_r[0][15:8]  <= 8'(dump_r.channel);
      corr_r[0][18:16] <= next_state;
      corr_r[0][24]    <= dump_r.bad;
      corr_r[0][25]    <= dump_r.parity;
      corr_r[0][26]    <= dump_r.saturated;
      corr_r[0][27]    <= dump_r.status.sync;
      corr_r[0][28]    <= dump_r.reload;
      corr_r[1]        <= dump_r.sample;
      for (int arm = 0; arm < ARMS; arm++) begin
        corr_r[2+arm] <= {dump_r.acc[arm+ARMS], dump_r.acc[arm]};
      end
      corr_r[8] <= {fll, pll};
      corr_r[9] <= {pli, cn0_now, dll};
      if (rates_now) begin
        corr_r[10] <= {code_rate, carr_rate};
      end
      if (post_update) begin
        corr_r[11] <= dump_apply;
      end
    end
  end

  assign o_corr_valid = corr_valid_r;
  assign o_corr       = corr_r;

  // EVENTS
  mls_loop_events #(
      .LANE_CHANNELS(LANE_CHANNELS)
  ) u_events (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_time         (i_time),
      .i_commit       (commit),
      .i_ev_track     (ev_track),
      .i_ev_loss      (ev_loss),
      .i_ev_lost      (ev_lost),
      .i_attempts     (attempts),
      .i_slip         (slip),
      .i_channel      (dump_r.channel),
      .i_sample       (dump_r.sample),
      .i_cn0          (cn0_now),
      .i_pli          (pli),
      .i_envelope     (envelope),
      .i_pll          (pll),
      .i_ev_sync      (ev_sync),
      .i_sync         (sync_result),
      .i_error        (report_error || fsm_error),
      .i_error_channel(report_error ? report.channel : dump_r.channel),
      .i_error_sample (report_error ? report.sample : dump_r.sample),
      .i_error_cause  (report_error ? CAUSE_RELOAD_FAIL : CAUSE_PARITY),
      .o_error_free   (error_free),
      .i_upd_late     (i_upd_late),
      .i_load_refused (i_load_refused),
      .i_late_slot    (i_late_slot),
      .i_load         (cmd_run || vload_run || report_error),
      .i_load_channel (report_error ? report.channel : load_channel),
      .i_load_verify  (vload_run),
      .o_event_valid  (o_event_valid),
      .o_event        (o_event),
      .o_drops        (event_drops),
      .o_rerun_valid  (o_vrerun_valid),
      .o_rerun_channel(o_vrerun_channel),
      .o_reruns       (reruns)
  );

  // COMMAND DROPS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_drops_r <= '0;
    end else begin
      cmd_drops_r <= cmd_drops_r + 32'(cmd_drop) + 32'(vload_drop)
                   + 32'(start_cmd && cmd_refused) + 32'(start_vload && vload_refused);
    end
  end

  // REACQUISITION REQUEST
  logic      vreq_valid_r;
  estimate_t vreq_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vreq_valid_r <= 1'b0;
    end else begin
      vreq_valid_r <= commit && request;
    end
  end

  always_ff @(posedge i_clk) begin
    if (commit && request) begin
      vreq_r.channel <= dump_r.channel;
      vreq_r.sample  <= dump_r.sample + 1'b1;
      vreq_r.phase   <= dump_r.phase;
    end
  end

  // SECONDARY SYNC
  logic sync_busy;

  mls_loop_sync #(
      .CHANNELS  (CHANNELS),
      .CODE_WORDS(CODE_WORDS)
  ) u_sync (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_mismatch_limit(sync_mismatch),
      .i_chan_cfg      (i_chan_cfg),
      .i_first         (first_step),
      .i_commit        (commit),
      .i_error         (fsm_error),
      .i_good          (fsm_good),
      .i_state         (cur_state),
      .i_dump          (dump_r),
      .i_word          (sync_word),
      .o_word          (sync_commit_word),
      .o_ev_sync       (ev_sync),
      .o_result        (sync_result),
      .i_cancel        (fsm_set),
      .i_cancel_channel(fsm_set_channel),
      .o_cr_valid      (o_cr_valid),
      .i_cr_ready      (i_cr_ready),
      .o_cr_addr       (o_cr_addr),
      .i_cr_rvalid     (i_cr_rvalid),
      .i_cr_rdata      (i_cr_rdata),
      .o_busy          (sync_busy)
  );

  // HANDOVER
  logic      handover_track;
  estimate_t handover_estimate;
  logic      handover_leave;
  chan_t     handover_leave_channel;
  logic      handover_req_valid;
  estimate_t handover_req;
  logic      handover_pending;

  always_comb begin
    handover_track = commit && ev_track
                  && (i_chan_cfg[INDEX_W'(dump_r.channel)].signal_type == SIG_L1C);
    handover_estimate.channel = dump_r.channel;
    handover_estimate.sample = dump_r.sample + 1'b1;
    handover_estimate.phase = dump_r.phase;
    if (fsm_set) begin
      handover_leave         = (o_chan_state[INDEX_W'(fsm_set_channel)] == ST_TRACK);
      handover_leave_channel = fsm_set_channel;
    end else begin
      handover_leave         = commit && (cur_state == ST_TRACK) && (next_state != ST_TRACK);
      handover_leave_channel = dump_r.channel;
    end
  end

  mls_loop_handover #(
      .CHANNELS(CHANNELS)
  ) u_handover (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_chan_cfg      (i_chan_cfg),
      .i_chan_state    (o_chan_state),
      .i_track         (handover_track),
      .i_stay          (commit && (next_state == ST_TRACK)),
      .i_track_estimate(handover_estimate),
      .i_leave         (handover_leave),
      .i_leave_channel (handover_leave_channel),
      .i_end_valid     (i_hend_valid),
      .i_end           (i_hend),
      .i_retry_interval(handover_retry),
      .i_clear         (fsm_set || fsm_error),
      .i_clear_channel (fsm_set ? fsm_set_channel : dump_r.channel),
      .o_req_valid     (handover_req_valid),
      .o_req           (handover_req),
      .o_abort_valid   (o_vabort_valid),
      .o_abort_channel (o_vabort_channel),
      .o_pending       (handover_pending),
      .o_mark          (handover_mark)
  );

  assign o_vreq_valid = vreq_valid_r || handover_req_valid;
  assign o_vreq_kind  = handover_req_valid ? TASK_HANDOVER : TASK_REACQ;
  assign o_vreq       = handover_req_valid ? handover_req : vreq_r;

  // Ready is not looked at, because a push that meets a full ring is dropped by design.
  logic unused;
  assign unused = ^{i_corr_ready, i_event_ready, i_glb_cfg, dump_r.status.state, dump_r.status.slip,
                    dump_r.status.sec_invert, sync_busy, report_drop};

`ifndef SYNTHESIS
  property p_lane_order;
    @(posedge i_clk) disable iff (!i_rst_n)
      (o_dump_pop[0] && i_dump_valid[1]) |-> (i_dump[0].sample <= i_dump[1].sample);
  endproperty
  a_lane_order :
  assert property (p_lane_order);

  property p_lane0_first_in_sample;
    @(posedge i_clk) disable iff (!i_rst_n)
      (o_dump_pop[1] && !i_dump_valid[0])
        |-> ((i_dump[1].sample != i_time) || (32'(i_frame_cycle) >= LANE0_LAST_HEAD));
  endproperty
  a_lane0_first_in_sample :
  assert property (p_lane0_first_in_sample);

  property p_one_pop;
    @(posedge i_clk) disable iff (!i_rst_n) !(o_dump_pop[0] && o_dump_pop[1]);
  endproperty
  a_one_pop :
  assert property (p_one_pop);

  property p_pop_valid;
    @(posedge i_clk) disable iff (!i_rst_n)
      (o_dump_pop[0] |-> i_dump_valid[0]) and (o_dump_pop[1] |-> i_dump_valid[1]);
  endproperty
  a_pop_valid :
  assert property (p_pop_valid);

  property p_dump_channel;
    @(posedge i_clk) disable iff (!i_rst_n) take_dump |-> (32'(i_dump[take_lane].channel) < CHANNELS);
  endproperty
  a_dump_channel :
  assert property (p_dump_channel);

  property p_one_post;
    @(posedge i_clk) disable iff (!i_rst_n) !(o_upd_valid[0] && o_upd_valid[1]);
  endproperty
  a_one_post :
  assert property (p_one_post);

  property p_program_bound;
    @(posedge i_clk) disable iff (!i_rst_n) busy_r |-> (32'(step_r) <= S_COMMIT);
  endproperty
  a_program_bound :
  assert property (p_program_bound);

  property p_no_cmd_while_busy;
    @(posedge i_clk) disable iff (!i_rst_n)
      (busy_r || applied_run_r) |-> !(start_cmd || start_report || start_vload || start_applied);
  endproperty
  a_no_cmd_while_busy :
  assert property (p_no_cmd_while_busy);

  property p_one_request;
    @(posedge i_clk) disable iff (!i_rst_n) !(vreq_valid_r && handover_req_valid);
  endproperty
  a_one_request :
  assert property (p_one_request);

  property p_request_room;
    @(posedge i_clk) disable iff (!i_rst_n) (commit && request) |-> !handover_pending;
  endproperty
  a_request_room :
  assert property (p_request_room);

  property p_report_room;
    @(posedge i_clk) disable iff (!i_rst_n) !report_drop && !(i_reload_done[0] && i_reload_done[1]);
  endproperty
  a_report_room :
  assert property (p_report_room);

  property p_error_dump_dropped;
    @(posedge i_clk) disable iff (!i_rst_n) commit |-> (cur_state != ST_ERROR) && (cur_state != ST_IDLE);
  endproperty
  a_error_dump_dropped :
  assert property (p_error_dump_dropped);

  // A refused load leaves its channel in the state it had when the load was posted.
  chan_state_e posted_state_r[CHANNELS];

  always_ff @(posedge i_clk) begin
    if (start_load) begin
      posted_state_r[INDEX_W'(load_channel)] <= o_chan_state[INDEX_W'(load_channel)];
    end
  end

  for (genvar c = 0; c < CHANNELS; c++) begin : g_refused_check
    property p_refused_load_keeps_state;
      @(posedge i_clk) disable iff (!i_rst_n)
        (refused_set[c] && posted_r[c]) |-> (o_chan_state[c] == posted_state_r[c]);
    endproperty
    a_refused_load_keeps_state :
    assert property (p_refused_load_keeps_state);
  end

  property p_applied_before_dump;
    @(posedge i_clk) disable iff (!i_rst_n)
      take_dump |-> !applied_r[INDEX_W'(i_dump[take_lane].channel)];
  endproperty
  a_applied_before_dump :
  assert property (p_applied_before_dump);

  initial begin
    assert (S_COMMIT < 200)
    else $error("program longer than the dump budget");
    assert ((CHANNELS % LANES) == 0)
    else $error("channel count must be even");
    assert (LANE0_LAST_HEAD < FRAME_CYCLES)
    else $error("lane 0 dumps must reach the FIFO within their frame");
  end
`endif

endmodule

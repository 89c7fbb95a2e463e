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

    // SETS REPLACED AT A DUMP BOUNDARY
    input  chan_cfg_t                    i_prior_cfg    [CHANNELS],
    input  logic                         i_prior_valid  [CHANNELS],
    input  logic      [SET_SAMPLE_W-1:0] i_prior_sample [CHANNELS],
    output logic                         o_prior_release,
    output chan_t                        o_prior_channel,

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
  localparam int unsigned INDEX_W = (CHANNELS > 1) ? $clog2(CHANNELS) : 1;
  localparam int unsigned CODE_WORDS = (CODE_CHIPS + CODE_WORD_CHIPS - 1) / CODE_WORD_CHIPS;

  // REGISTER WINDOW
  loop_profile_t                  profile        [PROFILES];
  lock_cfg_t                      lock_cfg;
  recover_cfg_t                   recover_cfg;
  logic          [          31:0] event_drops;
  logic          [          31:0] cmd_drops;
  logic          [          31:0] reruns;
  logic          [MISMATCH_W-1:0] sync_mismatch;
  logic          [ RECOVER_W-1:0] handover_retry;
  logic signed   [          15:0] cn0_offset_e1;

  mls_loop_regs u_regs (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_reg_req       (i_reg_req),
      .o_reg_rsp       (o_reg_rsp),
      .i_event_drops   (event_drops),
      .i_cmd_drops     (cmd_drops),
      .i_reruns        (reruns),
      .o_profile       (profile),
      .o_lock_cfg      (lock_cfg),
      .o_recover_cfg   (recover_cfg),
      .o_sync_mismatch (sync_mismatch),
      .o_handover_retry(handover_retry),
      .o_cn0_offset_e1 (cn0_offset_e1)
  );

  // COMMANDS, STATE LOADS AND RELOAD REPORTS
  logic           start_cmd;
  logic           start_report;
  logic           start_vload;
  logic           start_applied;
  logic           error_free;
  logic           cmd_valid;
  chan_cmd_t      cmd;
  logic           vload_valid;
  state_load_t    vload;
  logic           report_valid;
  reload_report_t report;
  logic           cmd_run;
  logic           vload_run;
  logic           report_fail;
  logic           report_arm;
  logic           report_limit;
  logic           report_error;
  logic           start_load;
  logic           stop_run;
  logic           handover_mark [CHANNELS];

  mls_loop_inputs #(
      .CHANNELS  (CHANNELS),
      .CODE_CHIPS(CODE_CHIPS)
  ) u_inputs (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_time         (i_time),
      .i_cmd_valid    (i_cmd_valid),
      .i_cmd          (i_cmd),
      .i_vload_valid  (i_vload_valid),
      .i_vload        (i_vload),
      .i_reload_done  (i_reload_done),
      .i_reload_slot  (i_reload_slot),
      .i_reload_ok    (i_reload_ok),
      .i_chan_state   (o_chan_state),
      .i_handover_mark(handover_mark),
      .i_chan_cfg     (i_chan_cfg),
      .o_cmd_valid    (cmd_valid),
      .o_cmd          (cmd),
      .o_vload_valid  (vload_valid),
      .o_vload        (vload),
      .o_report_valid (report_valid),
      .o_report       (report),
      .i_cmd_pop      (start_cmd),
      .i_vload_pop    (start_vload),
      .i_report_pop   (start_report),
      .o_cmd_run      (cmd_run),
      .o_vload_run    (vload_run),
      .o_report_error (report_fail),
      .o_report_arm   (report_arm),
      .o_cmd_drops    (cmd_drops)
  );

  // SEQUENCER
  logic                         busy_r;
  logic          [  STEP_W-1:0] step_r;
  dump_t                        dump_r;
  loop_profile_t                chan_profile_r;
  logic          [        31:0] head_start_r;
  logic          [        31:0] cycle_r;
  logic                         applied_any;
  logic                         applied_run;
  chan_t                        applied_channel;
  logic                         applied_reacq;
  logic          [CHANNELS-1:0] posted;
  posted_load_t                 posted_load;
  logic                         first_step;
  logic                         commit;
  logic          [        31:0] integration_start;
  loop_word_t                   word;
  sync_word_t                   sync_word;
  loop_word_t                   commit_word;
  loop_word_t                   load_word;
  loop_word_t                   skip_word;
  sync_word_t                   sync_commit_word;
  chan_state_e                  cur_state;

  mls_loop_seq #(
      .CHANNELS(CHANNELS)
  ) u_seq (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_time             (i_time),
      .i_frame_cycle      (i_frame_cycle),
      .i_dump_valid       (i_dump_valid),
      .o_dump_pop         (o_dump_pop),
      .i_dump             (i_dump),
      .i_cmd_valid        (cmd_valid),
      .i_report_valid     (report_valid),
      .i_error_free       (error_free),
      .i_applied_any      (applied_any),
      .i_applied_run      (applied_run),
      .i_applied_channel  (applied_channel),
      .i_vload_valid      (vload_valid),
      .o_start_cmd        (start_cmd),
      .o_start_report     (start_report),
      .o_start_applied    (start_applied),
      .o_start_vload      (start_vload),
      .i_state            (cur_state),
      .i_posted           (posted),
      .o_busy             (busy_r),
      .o_step             (step_r),
      .o_dump             (dump_r),
      .o_head_start       (head_start_r),
      .o_cycle            (cycle_r),
      .o_first_step       (first_step),
      .o_commit           (commit),
      .o_integration_start(integration_start),
      .o_word             (word),
      .o_sync_word        (sync_word),
      .i_commit_word      (commit_word),
      .i_skip_word        (skip_word),
      .i_sync_commit_word (sync_commit_word),
      .i_load_word        (load_word)
  );

  // CHANNEL SET OF THE DUMP
  signal_e   first_signal;
  chan_cfg_t dump_cfg;

  mls_loop_set #(
      .CHANNELS(CHANNELS)
  ) u_set (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_chan_cfg       (i_chan_cfg),
      .i_prior_cfg      (i_prior_cfg),
      .i_prior_valid    (i_prior_valid),
      .i_prior_sample   (i_prior_sample),
      .i_profile        (profile),
      .i_first          (first_step),
      .i_channel        (dump_r.channel),
      .i_sample         (dump_r.sample[SET_SAMPLE_W-1:0]),
      .o_first_signal   (first_signal),
      .o_cfg            (dump_cfg),
      .o_profile        (chan_profile_r),
      .o_release        (o_prior_release),
      .o_release_channel(o_prior_channel)
  );

  sync_result_t                 sync_result;
  logic                         ev_sync;

  // CHANNEL STATE MACHINE
  logic                         fsm_eval;
  logic                         fsm_good;
  logic                         fsm_fault;
  logic                         fsm_error;
  logic                         fsm_set;
  chan_t                        fsm_set_channel;
  chan_state_e                  fsm_set_state;
  logic                         fsm_set_keep;
  chan_state_e                  next_state;
  logic         [  COUNT_W-1:0] next_count;
  logic         [RECOVER_W-1:0] next_state_dumps;
  logic         [  COUNT_W-1:0] next_bump_early;
  logic         [  COUNT_W-1:0] next_bump_late;
  logic                         code_step;
  logic signed  [          7:0] step_sixteenths;
  logic                         ve_above;
  logic                         vl_above;
  logic                         post_update;
  logic                         set_rates;
  logic                         slip;
  logic                         ev_track;
  logic                         ev_loss;
  logic                         ev_lost;
  logic         [  COUNT_W-1:0] attempts;
  logic                         request;
  logic signed  [         15:0] pli;
  logic         [         31:0] envelope;
  logic signed  [         31:0] pll;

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

  // C/N0 OFFSET OF THE DUMP'S SIGNAL
  logic signed [15:0] cn0_offset_r;

  always_ff @(posedge i_clk) begin
    if (first_step) begin
      cn0_offset_r <= (first_signal == SIG_E1) ? cn0_offset_e1 : lock_cfg.cn0_offset;
    end
  end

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
      .i_cn0_offset(cn0_offset_r),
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

  // COMMIT
  logic               rates_now;
  chan_phase_t        load_phase;
  chan_t              load_channel;
  stime_t             load_apply;
  logic        [15:0] cn0_now;

  always_comb begin
    fsm_eval  = commit;
    // A front-end fault takes its own rule even when the dump also holds a code fault.
    fsm_good  = !dump_r.fe_fault && !dump_r.parity && !dump_r.reload;
    fsm_fault = dump_r.fe_fault;
    rates_now = post_update && set_rates;
    if (start_cmd) begin
      load_phase   = cmd.phase;
      load_channel = cmd.channel;
      load_apply   = cmd.stamp + stime_t'(i_glb_cfg.update_delay);
    end else begin
      load_phase   = vload.phase;
      load_channel = vload.channel;
      load_apply   = vload.apply;
    end
  end

  mls_loop_word u_word (
      .i_word       (word),
      .i_sample     (dump_r.sample),
      .i_good       (fsm_good),
      .i_count      (next_count),
      .i_state_dumps(next_state_dumps),
      .i_bump_early (next_bump_early),
      .i_bump_late  (next_bump_late),
      .i_pll        (pll),
      .i_cn0_log2   (lock_cfg.cn0_log2),
      .i_cn0        (cn0_calc),
      .i_sum_mag    (sum_mag),
      .i_sum_pow    (sum_pow),
      .i_rates      (rates_now),
      .i_third_order(chan_profile_r.third_order),
      .i_freq       (freq),
      .i_accel      (accel),
      .i_code_int   (code_int),
      .i_load       (posted_load),
      .o_commit     (commit_word),
      .o_skip       (skip_word),
      .o_load       (load_word),
      .o_cn0        (cn0_now)
  );

  // POSTED LOADS
  logic                       post_clear;
  logic         [INDEX_W-1:0] post_clear_channel;
  posted_load_t               post_load;

  always_comb begin
    post_load.apply     = load_apply;
    post_load.carr_rate = load_phase.carr_rate;
    post_load.code_rate = load_phase.code_rate;

    // Any other post for the channel replaces its load in the lane.
    post_clear          = report_error || stop_run || (commit && post_update);
    if (report_error) begin
      post_clear_channel = INDEX_W'(report.channel);
    end else if (stop_run) begin
      post_clear_channel = INDEX_W'(cmd.channel);
    end else begin
      post_clear_channel = INDEX_W'(dump_r.channel);
    end
  end

  mls_loop_loads #(
      .CHANNELS(CHANNELS)
  ) u_loads (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_post         (start_load),
      .i_post_channel (INDEX_W'(load_channel)),
      .i_post_load    (post_load),
      .i_post_reacq   (vload_run && (vload.kind == TASK_REACQ)),
      .i_clear        (post_clear),
      .i_clear_channel(post_clear_channel),
      .i_load_applied (i_load_applied),
      .i_load_refused (i_load_refused),
      .i_late_slot    (i_late_slot),
      .i_start        (start_applied),
      .o_pending      (applied_any),
      .o_run          (applied_run),
      .o_run_channel  (applied_channel),
      .o_run_reacq    (applied_reacq),
      .o_run_load     (posted_load),
      .o_posted       (posted),
      .i_chan_state   (o_chan_state)
  );

  // COMMANDS AND REPORTS THAT SET THE STATE
  always_comb begin
    start_load = (cmd_run && (cmd.op == CMD_START)) || vload_run;
    stop_run = cmd_run && (cmd.op == CMD_STOP);
    fsm_set = stop_run || applied_run || report_error;
    if (report_error) begin
      fsm_set_channel = report.channel;
      fsm_set_state   = ST_ERROR;
    end else if (applied_run) begin
      fsm_set_channel = applied_channel;
      fsm_set_state   = ST_PULL_IN;
    end else begin
      fsm_set_channel = cmd.channel;
      fsm_set_state   = ST_IDLE;
    end
    fsm_set_keep = applied_run && applied_reacq;
  end

  // PARITY AFTER A RELOAD AND RELOAD LIMIT
  logic parity_fault;
  logic epoch_end;
  logic at_limit;

  assign epoch_end = dump_r.phase.chip < dump_cfg.dump_chips;

  // E1 LENGTHS THE BUILD CANNOT HOLD
  // Dumps of an E1 channel end on multiples of DUMP_CHIPS, so an epoch that ends at a chip other
  // than 0 shows a dump length that does not divide the code.
  logic length_fault;
  logic length_fault_r;

  always_comb begin
    length_fault = (dump_cfg.signal_type == SIG_E1)
                && ((32'(dump_cfg.code_len) > CODE_CHIPS) || (dump_cfg.dump_chips == '0)
                    || (dump_cfg.dump_chips > dump_cfg.code_len)
                    || (epoch_end && (dump_r.phase.chip != '0)));
  end

  always_ff @(posedge i_clk) begin
    length_fault_r <= length_fault;
  end

  mls_loop_parity #(
      .CHANNELS(CHANNELS)
  ) u_parity (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_report        (report_arm),
      .i_report_channel(INDEX_W'(report.channel)),
      .i_report_sample (report.sample[31:0]),
      .o_limit         (at_limit),
      .i_read          (first_step),
      .i_commit        (commit),
      .i_channel       (INDEX_W'(dump_r.channel)),
      .i_start         (integration_start),
      .i_parity        (dump_r.parity),
      .i_reload        (dump_r.reload),
      .i_epoch_end     (epoch_end),
      .o_fault         (parity_fault),
      .i_clear         (fsm_set),
      .i_clear_channel (INDEX_W'(fsm_set_channel))
  );

  // A successful report at the limit enters ERROR in the same program as a failed one.
  assign report_limit = report_arm && at_limit;
  assign report_error = report_fail || report_limit;

  assign fsm_error = commit && (parity_fault || length_fault_r);

  // UPDATES, RECORDS AND REQUESTS
  logic      vreq_valid;
  estimate_t vreq;

  mls_loop_post #(
      .CHANNELS(CHANNELS)
  ) u_post (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_update_delay   (i_glb_cfg.update_delay),
      .i_cycle          (cycle_r),
      .i_head_start     (head_start_r),
      .i_error          (report_error),
      .i_error_channel  (report.channel),
      .i_error_sample   (report.sample),
      .i_command        (cmd_run || vload_run),
      .i_load           (start_load),
      .i_load_channel   (load_channel),
      .i_load_apply     (load_apply),
      .i_load_phase     (load_phase),
      .i_commit         (commit),
      .i_dump           (dump_r),
      .i_post           (post_update),
      .i_set_rates      (set_rates),
      .i_carr_rate      (carr_rate),
      .i_code_rate      (code_rate),
      .i_step           (code_step),
      .i_step_sixteenths(step_sixteenths),
      .i_next_state     (next_state),
      .i_slip           (slip),
      .i_sync           (sync_commit_word),
      .i_request        (request),
      .i_pll            (pll),
      .i_fll            (fll),
      .i_dll            (dll),
      .i_pli            (pli),
      .i_cn0            (cn0_now),
      .o_upd_valid      (o_upd_valid),
      .o_upd_slot       (o_upd_slot),
      .o_upd            (o_upd),
      .o_corr_valid     (o_corr_valid),
      .o_corr           (o_corr),
      .o_vreq_valid     (vreq_valid),
      .o_vreq           (vreq),
      .o_update_latency (o_update_latency)
  );

  // EVENTS
  logic [31:0] error_cause;

  always_comb begin
    if (report_limit) begin
      error_cause = CAUSE_RELOAD_LIMIT;
    end else if (report_fail) begin
      error_cause = CAUSE_RELOAD_FAIL;
    end else if (length_fault_r) begin
      error_cause = CAUSE_LENGTHS;
    end else begin
      error_cause = CAUSE_PARITY;
    end
  end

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
      .i_parity       (dump_r.parity),
      .i_error        (report_error || fsm_error),
      .i_error_channel(report_error ? report.channel : dump_r.channel),
      .i_error_sample (report_error ? report.sample : dump_r.sample),
      .i_error_cause  (error_cause),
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

  // SECONDARY SYNC
  logic sync_busy;

  mls_loop_sync #(
      .CHANNELS  (CHANNELS),
      .CODE_WORDS(CODE_WORDS)
  ) u_sync (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_mismatch_limit(sync_mismatch),
      .i_cfg           (dump_cfg),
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
  logic      handover_req_valid;
  estimate_t handover_req;
  logic      handover_pending;

  mls_loop_handover #(
      .CHANNELS(CHANNELS)
  ) u_handover (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_chan_cfg      (i_chan_cfg),
      .i_chan_state    (o_chan_state),
      .i_commit        (commit),
      .i_ev_track      (ev_track),
      .i_dump_channel  (dump_r.channel),
      .i_dump_signal   (dump_cfg.signal_type),
      .i_dump_sample   (dump_r.sample),
      .i_dump_phase    (dump_r.phase),
      .i_state         (cur_state),
      .i_next_state    (next_state),
      .i_set           (fsm_set),
      .i_set_channel   (fsm_set_channel),
      .i_end_valid     (i_hend_valid),
      .i_end           (i_hend),
      .i_retry_interval(handover_retry),
      .i_rerun_valid   (o_vrerun_valid),
      .i_rerun_channel (o_vrerun_channel),
      .i_clear         (fsm_set || fsm_error),
      .i_clear_channel (fsm_set ? fsm_set_channel : dump_r.channel),
      .o_req_valid     (handover_req_valid),
      .o_req           (handover_req),
      .o_abort_valid   (o_vabort_valid),
      .o_abort_channel (o_vabort_channel),
      .o_pending       (handover_pending),
      .o_mark          (handover_mark)
  );

  assign o_vreq_valid = vreq_valid || handover_req_valid;
  assign o_vreq_kind  = handover_req_valid ? TASK_HANDOVER : TASK_REACQ;
  assign o_vreq       = handover_req_valid ? handover_req : vreq;

  // Ready is not looked at, because a push that meets a full ring is dropped by design.
  logic unused;
  assign unused = ^{i_corr_ready, i_event_ready, i_glb_cfg, dump_r.status.state, dump_r.status.slip,
                    dump_r.status.sec_invert, sync_busy, report.ok, dump_cfg};

`ifndef SYNTHESIS
  property p_one_request;
    @(posedge i_clk) disable iff (!i_rst_n) !(vreq_valid && handover_req_valid);
  endproperty
  a_one_request :
  assert property (p_one_request);

  property p_request_room;
    @(posedge i_clk) disable iff (!i_rst_n) (commit && request) |-> !handover_pending;
  endproperty
  a_request_room :
  assert property (p_request_room);

  property p_error_dump_dropped;
    @(posedge i_clk) disable iff (!i_rst_n) commit |-> (cur_state != ST_ERROR) && (cur_state != ST_IDLE);
  endproperty
  a_error_dump_dropped :
  assert property (p_error_dump_dropped);

  property p_limit_from_served_report;
    @(posedge i_clk) disable iff (!i_rst_n)
      (report_error || fsm_error) && (error_cause == CAUSE_RELOAD_LIMIT) |->
        start_report && report.ok && (o_chan_state[INDEX_W'(report.channel)] != ST_IDLE) &&
        (o_chan_state[INDEX_W'(report.channel)] != ST_ERROR);
  endproperty
  a_limit_from_served_report :
  assert property (p_limit_from_served_report);

  // A code fault in the same dump never keeps a front-end fault from ending TRACK.
  property p_fault_leaves_track;
    @(posedge i_clk) disable iff (!i_rst_n)
      commit && dump_r.fe_fault && (cur_state == ST_TRACK) |-> (next_state inside {ST_PULL_IN, ST_ERROR});
  endproperty
  a_fault_leaves_track :
  assert property (p_fault_leaves_track);

  initial begin
    assert (S_COMMIT < 200)
    else $error("program longer than the dump budget");
    assert ((CHANNELS % LANES) == 0)
    else $error("channel count must be even");
  end
`endif

endmodule

// Task sequencer of one correlator group: dwells, M-of-N decision, state load and event.
module mls_verify_task
  import mls_pkg::*;
  import mls_verify_pkg::*;
#(
    parameter int unsigned FFT_POINTS = 65536
) (
    input logic                       i_clk,
    input logic                       i_rst_n,
    input logic                       i_tick,
    input logic         [FRAME_W-1:0] i_frame_cycle,
    input stime_t                     i_time,
    input sample_pair_t               i_sample,
    input glb_cfg_t                   i_glb_cfg,
    input logic         [ CHIP_W-1:0] i_code_len,
    input logic         [       31:0] i_cm_taps,
    input logic         [       31:0] i_cm_init,
    input logic         [       31:0] i_cl_taps,
    input logic         [       31:0] i_cl_init,
    input logic         [       19:0] i_cl_len,
    input logic                       i_load_busy,
    input chan_state_e                i_target_state,
    input logic         [       15:0] i_start_lead,
    input logic         [       31:0] i_if_l1,
    input logic         [       31:0] i_if_l2,

    // TASK
    input  logic          i_start,
    input  confirm_task_t i_task,
    input  task_e         i_kind,
    input  stored_est_t   i_estimate,  // reacquisition and handover
    input  logic          i_abort,     // handover abort for this group's channel
    output logic          o_busy,
    output chan_t         o_channel,
    output task_e         o_kind,

    // CORRELATORS
    output group_ctl_t   o_ctl,
    output group_cache_t o_cache,
    input  logic         i_result_valid,
    input  cell_result_t i_result,

    // CODE READS
    output logic              o_fetch_valid,
    output logic [WORD_W-1:0] o_fetch_word,
    input  logic              i_fetch_accept,
    input  logic              i_fetch_rvalid,
    input  logic [      31:0] i_fetch_pilot,
    input  logic              i_fetch_ok,      // the returned word passes parity

    // CODE RELOAD
    output logic o_reload_raise,   // raise the channel's lane reload request, at a tick
    input  logic i_reload_report,  // reload report of the channel's lane and slot
    input  logic i_reload_ok,

    // GENERATOR PLACEMENT
    output logic              o_jump_valid,
    output logic [      31:0] o_jump_taps,
    output logic [      31:0] o_jump_init,
    output logic [      19:0] o_jump_length,
    output logic [      19:0] o_jump_position,
    output logic [CELL_W-1:0] o_jump_cell,
    input  logic              i_jump_accept,
    input  logic              i_jump_rsp_valid,
    input  logic [      31:0] i_jump_rsp_state,
    input  logic [CELL_W-1:0] i_jump_rsp_cell,

    // RESULTS
    output logic        o_load_valid,
    output state_load_t o_load,
    input  logic        i_load_grant,
    output logic        o_event_valid,
    output event_t      o_event,
    output logic        o_event_last,   // the event is the task's last
    output logic        o_loaded,       // the task posted its state load
    input  logic        i_event_grant
);

  localparam int unsigned RANK_W = 3;

  task_state_e                     state_r;
  task_state_e                     state_nxt;
  logic        [ RANK_W-1:0]       rank_r;

  // TASK SETUP
  task_e                           kind_r;
  logic                            reacq;
  logic                            handover;
  logic                            target_free;
  logic        [EPOCH_W-1:0]       est_epoch_r;
  logic        [       63:0]       est_carr_r;
  logic        [       19:0]       origin_count;
  logic        [ CHIP_W-1:0]       origin_pair;
  logic        [        7:0]       id_r;
  chan_t                           channel_r;
  band_e                           band_r;
  logic        [       31:0]       code_rate_r;
  logic        [       31:0]       dwell_r;
  logic        [        3:0]       confirm_m_r;
  logic        [        3:0]       confirm_n_r;
  logic        [SCALE_W-1:0]       floor_scale_r;
  stime_t                          capture_start_r;
  logic        [        3:0]       count_r;
  logic        [POINT_W-1:0]       cand_point;
  logic                            unsupported;
  logic                            cm_like;  // CM stage followed by the CL stage
  logic                            composite;
  logic                            cl;
  logic                            e1;
  logic        [        1:0]       spacing;
  logic                            setting_bad;
  logic                            setting_bad_r;
  logic        [ CHIP_W-1:0]       code_len_r;  // composite chips for CM and CL
  logic        [       31:0]       cm_taps_r;
  logic        [       31:0]       cm_init_r;
  logic        [       31:0]       cl_taps_r;
  logic        [       31:0]       cl_init_r;
  logic        [       19:0]       cl_len_r;
  logic        [ WORD_W-1:0]       word_count_r;
  logic        [       47:0]       code_start_r;
  logic        [   BINS-1:0][31:0] carr_rate_r;
  logic        [       31:0]       cl_state;
  logic        [       19:0]       cl_count;
  logic                            lfsr_ready;  // CL state of the first dwell known

  mls_verify_setup #(
      .FFT_POINTS(FFT_POINTS),
      .RANK_W    (RANK_W)
  ) u_setup (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_glb_cfg      (i_glb_cfg),
      .i_code_len     (i_code_len),
      .i_cm_taps      (i_cm_taps),
      .i_cm_init      (i_cm_init),
      .i_cl_taps      (i_cl_taps),
      .i_cl_init      (i_cl_init),
      .i_cl_len       (i_cl_len),
      .i_target_state (i_target_state),
      .i_if_l1        (i_if_l1),
      .i_if_l2        (i_if_l2),
      .i_start        (i_start),
      .i_task         (i_task),
      .i_kind         (i_kind),
      .i_estimate     (i_estimate),
      .i_setup        (state_r == TASK_SETUP),
      .i_rates        (state_r == TASK_RATES),
      .i_wait_code    (state_r == TASK_WAIT_CODE),
      .i_rank         (rank_r),
      .o_kind         (kind_r),
      .o_reacq        (reacq),
      .o_handover     (handover),
      .o_target_free  (target_free),
      .o_est_epoch    (est_epoch_r),
      .o_est_carr     (est_carr_r),
      .o_origin_count (origin_count),
      .o_origin_pair  (origin_pair),
      .o_id           (id_r),
      .o_channel      (channel_r),
      .o_band         (band_r),
      .o_code_rate    (code_rate_r),
      .o_dwell        (dwell_r),
      .o_confirm_m    (confirm_m_r),
      .o_confirm_n    (confirm_n_r),
      .o_floor_scale  (floor_scale_r),
      .o_capture_start(capture_start_r),
      .o_count        (count_r),
      .o_cand_point   (cand_point),
      .o_unsupported  (unsupported),
      .o_cm_like      (cm_like),
      .o_composite    (composite),
      .o_cl           (cl),
      .o_e1           (e1),
      .o_spacing      (spacing),
      .o_setting_bad  (setting_bad),
      .o_setting_bad_r(setting_bad_r),
      .o_code_len     (code_len_r),
      .o_cm_taps      (cm_taps_r),
      .o_cm_init      (cm_init_r),
      .o_cl_taps      (cl_taps_r),
      .o_cl_init      (cl_init_r),
      .o_cl_len       (cl_len_r),
      .o_word_count   (word_count_r),
      .o_code_start   (code_start_r),
      .o_carr_rate    (carr_rate_r)
  );

  // PROPAGATION
  logic                            prop_start;
  logic                            prop_busy;
  logic                            prop_done;
  logic        [EPOCH_W-1:0]       prop_epoch;
  code_phase_t                     prop_code;
  logic        [       31:0]       prop_carr_cycles;
  logic        [       31:0]       prop_carr_frac;
  stime_t                          start_sample_r;
  stime_t                          load_sample_r;
  code_phase_t                     base_code_r;
  logic        [       31:0]       base_carr_r;
  logic                            round_done;
  stime_t                          prop_target;
  logic        [ CELL_W-1:0]       best_index;
  stime_t                          dwell_end_r;

  // CL STAGE
  // Every cell of the stage sits at the CM stage's load cell and rate.
  logic                            cl_stage_r;
  logic        [ CELL_W-1:0]       cm_cell_r;
  logic                            cm_lean_r;
  logic        [  BIN_W-1:0]       cm_bin_r;
  logic                            place_prop_start;
  stime_t                          place_target;
  logic        [  CELLS-1:0][31:0] bank_state;  // generators placed for the next dwell
  logic        [  CELLS-1:0][19:0] bank_count;

  // FINE DWELL AND LOAD CELL
  logic                            fine_r;
  logic                            fine_done;
  logic                            fine_decided_r;
  logic                            refine;
  logic                            success;
  logic        [ CELL_W-1:0]       fine_index_r;
  logic        [ CELL_W-1:0]       load_index;
  logic        [ROUND_W-1:0]       load_bin;
  logic        [        1:0]       cell_spacing;
  offset_t                         centre;
  stime_t                          event_start;

  mls_verify_phase u_phase (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_time         (i_time),
      .i_start_lead   (i_start_lead),
      .i_update_delay (i_glb_cfg.update_delay),
      .i_state        (state_r),
      .i_load_busy    (i_load_busy),
      .i_start        (prop_start),
      .i_capture_start(capture_start_r),
      .i_dwell_end    (dwell_end_r),
      .i_round_done   (round_done || fine_done),
      .i_place_launch (place_prop_start),
      .i_place_target (place_target),
      .i_cl_stage     (cl_stage_r),
      .i_carr_rate    (carr_rate_r),
      .i_cm_bin       (cm_bin_r),
      .i_cm_cell      (cm_cell_r),
      .i_cm_lean      (cm_lean_r),
      .i_final_bin    (load_bin),
      .i_final_index  (load_index),
      .i_spacing      (cell_spacing),
      .i_fine         (fine_r),
      .i_centre       (centre),
      .i_code_rate    (code_rate_r),
      .i_code_start   (code_start_r),
      .i_code_len     (code_len_r),
      .i_est_carr_frac(est_carr_r[31:0]),
      .o_busy         (prop_busy),
      .o_done         (prop_done),
      .o_epoch        (prop_epoch),
      .o_code         (prop_code),
      .o_carr_cycles  (prop_carr_cycles),
      .o_carr_frac    (prop_carr_frac),
      .o_target       (prop_target),
      .o_start_sample (start_sample_r),
      .o_load_sample  (load_sample_r),
      .o_base_code    (base_code_r),
      .o_base_carr    (base_carr_r)
  );

  // DWELLS AND ROUNDS
  logic                   frame_init;
  logic                   frame_first;
  logic                   frame_last;
  logic                   run_r;
  logic                   init_r;
  logic                   first_r;
  logic                   last_r;
  logic                   place_r;
  logic [           31:0] ctl_rate_r;
  logic                   failure;
  logic [            3:0] dwells;
  logic [            3:0] detections;
  logic [            3:0] bad_count;
  logic [  DWELL_MAX-1:0] detect_bits;
  logic [  DWELL_MAX-1:0] bad_bits;
  logic                   confirmed;
  logic [      BIN_W-1:0] best_bin;
  logic [      ACC_W-1:0] best_i;
  logic [      ACC_W-1:0] best_q;
  logic [CL_PERIOD_W-1:0] best_cand;

  assign frame_init = ((state_r == TASK_ARM) && (i_time == start_sample_r) && lfsr_ready) ||
                      ((state_r == TASK_CL_ARM) && (i_time == start_sample_r));

  mls_verify_dwells u_dwells (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_tick        (i_tick),
      .i_frame_cycle (i_frame_cycle),
      .i_time        (i_time),
      .i_sample      (i_sample),
      .i_state       (state_r),
      .i_start       (i_start),
      .i_band        (band_r),
      .i_dwell       (dwell_r),
      .i_init        (frame_init),
      .i_carr_rate   (carr_rate_r),
      .i_reacq       (reacq),
      .i_composite   (composite),
      .i_spacing     (spacing),
      .i_start_sample(start_sample_r),
      .i_floor_scale (floor_scale_r),
      .i_m           (confirm_m_r),
      .i_n           (confirm_n_r),
      .i_result_valid(i_result_valid),
      .i_result      (i_result),
      .o_frame_first (frame_first),
      .o_frame_last  (frame_last),
      .o_run         (run_r),
      .o_init        (init_r),
      .o_first       (first_r),
      .o_last        (last_r),
      .o_place       (place_r),
      .o_carr_rate   (ctl_rate_r),
      .o_dwell_end   (dwell_end_r),
      .o_round_done  (round_done),
      .o_success     (success),
      .o_failure     (failure),
      .o_rounds      (dwells),
      .o_detections  (detections),
      .o_bad_rounds  (bad_count),
      .o_detect_bits (detect_bits),
      .o_bad_bits    (bad_bits),
      .o_confirmed   (confirmed),
      .o_best_index  (best_index),
      .o_best_bin    (best_bin),
      .o_best_cand   (best_cand),
      .o_best_i      (best_i),
      .o_best_q      (best_q),
      .o_cl_stage    (cl_stage_r),
      .o_cm_cell     (cm_cell_r),
      .o_cm_lean     (cm_lean_r),
      .o_cm_bin      (cm_bin_r),
      .o_fine        (fine_r),
      .o_fine_done   (fine_done),
      .o_fine_decided(fine_decided_r),
      .o_refine      (refine),
      .o_fine_index  (fine_index_r),
      .o_load_index  (load_index),
      .o_load_bin    (load_bin),
      .o_cell_spacing(cell_spacing),
      .o_centre      (centre),
      .o_event_start (event_start)
  );

  always_comb begin
    o_ctl.run            = run_r;
    o_ctl.init           = init_r;
    o_ctl.place          = place_r;
    o_ctl.common_offset  = cl_stage_r;
    o_ctl.dwell_first    = first_r;
    o_ctl.dwell_last     = last_r;
    o_ctl.band           = band_r;
    o_ctl.composite      = composite;
    o_ctl.e1             = e1;
    o_ctl.spacing        = cell_spacing;
    o_ctl.centre         = centre;
    o_ctl.cl             = cl || cl_stage_r;
    o_ctl.lfsr_taps      = (cl || cl_stage_r) ? cl_taps_r : cm_taps_r;
    o_ctl.lfsr_init      = (cl || cl_stage_r) ? cl_init_r : cm_init_r;
    o_ctl.lfsr_start     = cl ? cl_state : cm_init_r;
    o_ctl.count_start    = cl ? cl_count : '0;
    o_ctl.cl_len         = cl_len_r;
    o_ctl.carr_rate      = ctl_rate_r;
    o_ctl.code_rate      = code_rate_r;
    o_ctl.code_len       = code_len_r;
    o_ctl.base_carr_frac = base_carr_r;
    o_ctl.base_code      = base_code_r;
    o_ctl.cell_lfsr      = bank_state;
    o_ctl.cell_count     = bank_count;
  end

  // CODE WORD CACHE
  logic cache_active;
  logic cache_full;
  logic fetch_inflight;

  assign cache_active = !composite &&
                        ((state_r == TASK_FETCH) || (state_r == TASK_ARM) || (state_r == TASK_DWELL));

  mls_verify_cache u_cache (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_init        ((state_r == TASK_PROP_BASE) && prop_done && !composite),
      .i_centre_chip (prop_code.chip),
      .i_centre_frac (prop_code.frac),
      .i_word_count  (word_count_r),
      .i_code_rate   (code_rate_r),
      .i_code_len    (code_len_r),
      .i_active      (cache_active),
      .i_advance     (i_tick && (state_r == TASK_DWELL) && !composite),
      .o_cache       (o_cache),
      .o_full        (cache_full),
      .o_inflight    (fetch_inflight),
      .o_fetch_valid (o_fetch_valid),
      .o_fetch_word  (o_fetch_word),
      .i_fetch_accept(i_fetch_accept),
      .i_fetch_rvalid(i_fetch_rvalid),
      .i_fetch_pilot (i_fetch_pilot)
  );

  // CL GENERATORS
  logic [EPOCH_W-1:0] frozen_epoch_r;
  logic [ CHIP_W-1:0] frozen_pair_r;
  logic [       19:0] frozen_count_r;
  logic               place_busy;
  logic               place_ready;
  logic               place_quiet;
  logic [EPOCH_W-1:0] cl_start_epoch;
  logic [ CHIP_W-1:0] pairs;
  logic               place_launch;
  logic               dwell_start;

  assign place_prop_start = place_launch;

  mls_verify_generators u_generators (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_tick          (i_tick),
      .i_state         (state_r),
      .i_cl            (cl),
      .i_origin_count  (origin_count),
      .i_origin_pair   (origin_pair),
      .i_cl_taps       (cl_taps_r),
      .i_cl_init       (cl_init_r),
      .i_cl_len        (cl_len_r),
      .i_code_len      (code_len_r),
      .i_dwell         (dwell_r),
      .i_round_done    (round_done || fine_done),
      .i_run           (run_r),
      .i_first         (first_r),
      .i_frame_first   (frame_first),
      .i_frame_last    (frame_last),
      .i_frame_init    (frame_init),
      .i_prop_done     (prop_done),
      .i_prop_busy     (prop_busy),
      .i_prop_epoch    (prop_epoch),
      .i_prop_chip     (prop_code.chip),
      .i_prop_target   (prop_target),
      .o_jump_valid    (o_jump_valid),
      .o_jump_taps     (o_jump_taps),
      .o_jump_init     (o_jump_init),
      .o_jump_length   (o_jump_length),
      .o_jump_position (o_jump_position),
      .o_jump_cell     (o_jump_cell),
      .i_jump_accept   (i_jump_accept),
      .i_jump_rsp_valid(i_jump_rsp_valid),
      .i_jump_rsp_state(i_jump_rsp_state),
      .i_jump_rsp_cell (i_jump_rsp_cell),
      .o_lfsr_ready    (lfsr_ready),
      .o_cl_state      (cl_state),
      .o_cl_count      (cl_count),
      .o_frozen_epoch  (frozen_epoch_r),
      .o_frozen_pair   (frozen_pair_r),
      .o_frozen_count  (frozen_count_r),
      .o_place_ready   (place_ready),
      .o_place_quiet   (place_quiet),
      .o_place_busy    (place_busy),
      .o_place_launch  (place_launch),
      .o_place_target  (place_target),
      .o_dwell_start   (dwell_start),
      .o_cl_start_epoch(cl_start_epoch),
      .o_bank_state    (bank_state),
      .o_bank_count    (bank_count),
      .o_pairs         (pairs)
  );

  // CODE PARITY
  // A bad read ends the attempt. The first one of a task raises the lane's reload request at
  // the next tick and the task waits for the report that follows. The parity events wait in a
  // buffer of their own, so the retry never waits for the event output.
  logic                parity_checked;
  logic                parity_bad;
  logic                reload_used_r;
  logic                raise_pending_r;
  logic                report_armed_r;
  logic                report_take;
  logic                code_fault_r;
  stime_t              fault_sample_r;
  logic   [WORD_W-1:0] read_word_r;
  logic                restarted_r;  // stale dwell results may still arrive
  stime_t              parity_sample_r                                      [PARITY_EVENTS];
  logic   [WORD_W-1:0] parity_word_r                                        [PARITY_EVENTS];
  logic   [       1:0] parity_count_r;
  logic                parity_head_r;
  logic                parity_pending;
  logic                parity_pop;
  logic                task_event_grant;
  event_t              task_event;
  event_t              parity_event;

  assign parity_checked = i_fetch_rvalid && !composite &&
                          ((state_r == TASK_FETCH) || (state_r == TASK_ARM) ||
                           (state_r == TASK_DWELL));
  assign parity_bad = parity_checked && !i_fetch_ok;
  assign report_take = report_armed_r && i_reload_report;
  assign o_reload_raise = raise_pending_r && i_tick;

  always_ff @(posedge i_clk) begin
    if (o_fetch_valid && i_fetch_accept) begin
      read_word_r <= o_fetch_word;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reload_used_r   <= 1'b0;
      raise_pending_r <= 1'b0;
      report_armed_r  <= 1'b0;
      code_fault_r    <= 1'b0;
      restarted_r     <= 1'b0;
    end else if (i_start) begin
      reload_used_r   <= 1'b0;
      raise_pending_r <= 1'b0;
      report_armed_r  <= 1'b0;
      code_fault_r    <= 1'b0;
      restarted_r     <= 1'b0;
    end else begin
      if (parity_bad && !reload_used_r) begin
        reload_used_r   <= 1'b1;
        raise_pending_r <= 1'b1;
      end else if (o_reload_raise) begin
        raise_pending_r <= 1'b0;
      end

      if (o_reload_raise) begin
        report_armed_r <= 1'b1;
      end else if (report_take) begin
        report_armed_r <= 1'b0;
      end

      if ((parity_bad && reload_used_r) || (report_take && !i_reload_ok)) begin
        code_fault_r <= 1'b1;
      end

      if (parity_bad) begin
        restarted_r <= 1'b1;
      end else if (frame_init) begin
        restarted_r <= 1'b0;
      end
    end
  end

  // The attempt of a start word has no T_0 yet, and a fine dwell follows its attempt's T_0.
  always_ff @(posedge i_clk) begin
    if (parity_bad) begin
      fault_sample_r <= ((state_r == TASK_DWELL) || fine_r) ? event_start : capture_start_r;
    end
  end

  // PARITY EVENTS
  assign parity_pending   = parity_count_r != '0;
  assign parity_pop       = parity_pending && i_event_grant;
  assign task_event_grant = i_event_grant && !parity_pending;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      parity_count_r <= '0;
      parity_head_r  <= 1'b0;
    end else begin
      parity_count_r <= parity_count_r + 2'(parity_bad) - 2'(parity_pop);
      if (parity_pop) begin
        parity_head_r <= !parity_head_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (parity_bad) begin
      parity_sample_r[parity_head_r^parity_count_r[0]] <= i_time;
      parity_word_r[parity_head_r^parity_count_r[0]]   <= read_word_r;
    end
  end

  always_comb begin
    parity_event         = '0;
    parity_event.code    = EV_PARITY;
    parity_event.channel = 8'(channel_r);
    parity_event.sample  = parity_sample_r[parity_head_r];
    parity_event.args[0] = 32'd1;
    parity_event.args[1] = 32'(parity_word_r[parity_head_r]);
  end

  // SEQUENCE
  logic       step_done;
  logic       task_event_last;
  logic       aborting_r;
  logic [1:0] abort_reason_r;
  logic       load_sent_r;
  logic       abort_take;
  logic       target_lost;

  mls_verify_seq #(
      .RANK_W(RANK_W)
  ) u_seq (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_tick         (i_tick),
      .i_start        (i_start),
      .i_abort        (i_abort),
      .i_handover     (handover),
      .i_target_free  (target_free),
      .i_unsupported  (unsupported),
      .i_setting_bad  (setting_bad),
      .i_setting_bad_r(setting_bad_r),
      .i_cm_like      (cm_like),
      .i_count        (count_r),
      .i_load_busy    (i_load_busy),
      .i_prop_done    (prop_done),
      .i_prop_busy    (prop_busy),
      .i_start_missed (i_tick && (i_time >= start_sample_r)),
      .i_at_start     (i_tick && (i_time == start_sample_r)),
      .i_lfsr_ready   (lfsr_ready),
      .i_fetched      (cache_full || composite),
      .i_round_done   (round_done),
      .i_refine       (refine),
      .i_fine_done    (fine_done),
      .i_success      (success),
      .i_failure      (failure),
      .i_confirmed    (confirmed),
      .i_cl_stage     (cl_stage_r),
      .i_place_ready  (place_ready),
      .i_place_quiet  (place_quiet),
      .i_place_busy   (place_busy),
      .i_step_done    (step_done),
      .i_parity_bad   (parity_bad),
      .i_code_fault   (code_fault_r),
      .i_report_take  (report_take),
      .i_report_ok    (i_reload_ok),
      .i_load_valid   (o_load_valid),
      .i_load_grant   (i_load_grant),
      .i_event_grant  (task_event_grant),
      .o_state        (state_r),
      .o_state_nxt    (state_nxt),
      .o_rank         (rank_r),
      .o_aborting     (aborting_r),
      .o_abort_reason (abort_reason_r),
      .o_load_sent    (load_sent_r),
      .o_abort_take   (abort_take),
      .o_target_lost  (target_lost),
      .o_event_last   (task_event_last)
  );

  assign o_event_last = task_event_last && !parity_pending;

  assign prop_start   = ((state_r == TASK_WAIT_CODE) && !i_load_busy) || (state_r == TASK_ALIGN) ||
                        (state_r == TASK_CL_SETUP) || place_prop_start ||
                        (((state_r == TASK_DWELL) || (state_r == TASK_CL_DWELL)) &&
                         (state_nxt == TASK_PROP_LOAD));

  // STATE LOAD AND EVENT

  mls_verify_report #(
      .RANK_W(RANK_W)
  ) u_report (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_kind          (kind_r),
      .i_channel       (channel_r),
      .i_id            (id_r),
      .i_capture_start (capture_start_r),
      .i_rank          (rank_r),
      .i_cand_point    (cand_point),
      .i_unsupported   (unsupported),
      .i_setting_bad   (setting_bad_r),
      .i_cl            (cl),
      .i_cl_stage      (cl_stage_r),
      .i_pairs         (pairs),
      .i_cl_len        (cl_len_r),
      .i_code_rate     (code_rate_r),
      .i_carr_rate     (carr_rate_r),
      .i_est_epoch     (est_epoch_r),
      .i_est_carr      (est_carr_r),
      .i_phase_valid   ((state_r == TASK_PROP_LOAD) && prop_done),
      .i_step          (state_r == TASK_STEP),
      .i_load_sample   (load_sample_r),
      .i_epoch         (prop_epoch),
      .i_code          (prop_code),
      .i_carr_cycles   (prop_carr_cycles),
      .i_carr_frac     (prop_carr_frac),
      .i_cm_bin        (cm_bin_r),
      .i_cl_start_epoch(cl_start_epoch),
      .i_frozen_epoch  (frozen_epoch_r),
      .i_frozen_pair   (frozen_pair_r),
      .i_frozen_count  (frozen_count_r),
      .o_step_done     (step_done),
      .o_load          (o_load),
      .i_aborting      (aborting_r),
      .i_abort_reason  (abort_reason_r),
      .i_load_sent     (load_sent_r),
      .i_code_fault    (code_fault_r),
      .i_fault_sample  (fault_sample_r),
      .i_start_sample  (event_start),
      .i_dwells        (dwells),
      .i_detections    (detections),
      .i_bad_count     (bad_count),
      .i_detect_bits   (detect_bits),
      .i_bad_bits      (bad_bits),
      .i_confirmed     (confirmed),
      .i_best_index    (best_index),
      .i_fine          (fine_decided_r),
      .i_fine_index    (fine_index_r),
      .i_best_bin      (best_bin),
      .i_best_cand     (best_cand),
      .i_best_i        (best_i),
      .i_best_q        (best_q),
      .o_event         (task_event)
  );

  assign o_load_valid  = (state_r == TASK_LOAD) && !target_lost && !abort_take;
  assign o_event_valid = parity_pending || (state_r == TASK_EVENT);
  assign o_event       = parity_pending ? parity_event : task_event;
  assign o_loaded      = load_sent_r;
  assign o_busy        = (state_r != TASK_IDLE) || fetch_inflight;
  assign o_channel     = channel_r;
  assign o_kind        = kind_r;

  logic unused_bits;
  assign unused_bits = ^{prop_busy, cl_state};

`ifndef SYNTHESIS
  property p_start_when_idle;
    @(posedge i_clk) disable iff (!i_rst_n) i_start |-> !o_busy;
  endproperty
  a_start_when_idle :
  assert property (p_start_when_idle);

  property p_prop_free;
    @(posedge i_clk) disable iff (!i_rst_n) prop_start |-> !prop_busy;
  endproperty
  a_prop_free :
  assert property (p_prop_free);

  property p_load_held;
    @(posedge i_clk) disable iff (!i_rst_n)
      o_load_valid && !i_load_grant |=> o_load_valid && $stable(
        o_load
    ) || aborting_r;
  endproperty
  a_load_held :
  assert property (p_load_held);

  property p_event_held;
    @(posedge i_clk) disable iff (!i_rst_n)
      o_event_valid && !i_event_grant |=> o_event_valid && $stable(
        o_event
    );
  endproperty
  a_event_held :
  assert property (p_event_held);

  property p_reacq_load_fine;
    @(posedge i_clk) disable iff (!i_rst_n) o_load_valid && reacq |-> fine_decided_r;
  endproperty
  a_reacq_load_fine :
  assert property (p_reacq_load_fine);

  property p_placed_in_time;
    @(posedge i_clk) disable iff (!i_rst_n) dwell_start |-> place_ready;
  endproperty
  a_placed_in_time :
  assert property (p_placed_in_time);

  property p_results_only_while_running;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_result_valid |-> (state_r == TASK_DWELL) || (state_r == TASK_CL_DWELL) || aborting_r ||
                         restarted_r;
  endproperty
  a_results_only_while_running :
  assert property (p_results_only_while_running);

  // No state load comes from an attempt that read a bad word, until its reload is reported.
  property p_no_load_while_reloading;
    @(posedge i_clk) disable iff (!i_rst_n)
      (state_r == TASK_RELOAD) || (raise_pending_r || report_armed_r) |-> !o_load_valid;
  endproperty
  a_no_load_while_reloading :
  assert property (p_no_load_while_reloading);

  property p_one_reload;
    @(posedge i_clk) disable iff (!i_rst_n) parity_bad && reload_used_r |=> !raise_pending_r;
  endproperty
  a_one_reload :
  assert property (p_one_reload);

  property p_raise_at_tick_only;
    @(posedge i_clk) disable iff (!i_rst_n) o_reload_raise |-> i_tick && (state_r == TASK_RELOAD);
  endproperty
  a_raise_at_tick_only :
  assert property (p_raise_at_tick_only);

  property p_parity_buffer_room;
    @(posedge i_clk) disable iff (!i_rst_n) parity_bad |-> (parity_count_r < 2'(PARITY_EVENTS));
  endproperty
  a_parity_buffer_room :
  assert property (p_parity_buffer_room);

  property p_pilot_reads_only;
    @(posedge i_clk) disable iff (!i_rst_n) parity_bad |-> !composite;
  endproperty
  a_pilot_reads_only :
  assert property (p_pilot_reads_only);

  property p_idle_with_no_parity_event;
    @(posedge i_clk) disable iff (!i_rst_n) (state_r == TASK_IDLE) |-> !parity_pending;
  endproperty
  a_idle_with_no_parity_event :
  assert property (p_idle_with_no_parity_event);
`endif

endmodule

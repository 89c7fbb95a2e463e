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
    input  estimate_t     i_estimate,  // reacquisition and handover
    input  logic          i_repeat,    // repeats a task whose load was refused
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
    input  logic        i_event_grant
);

  localparam int unsigned LOG2_POINTS = $clog2(FFT_POINTS);
  localparam int unsigned DWELL_MIN = 16;
  localparam int unsigned RANK_W = 3;

  task_state_e                               state_r;
  task_state_e                               state_nxt;

  // TASK FIELDS
  logic        [           7:0]              id_r;
  chan_t                                     channel_r;
  band_e                                     band_r;
  acq_signal_e                               signal_r;
  logic                                      half_bin_r;
  logic        [          31:0]              carr_word_r;
  logic        [          31:0]              code_rate_r;
  logic        [          31:0]              dwell_r;
  logic        [          39:0]              step_r;
  logic        [           3:0]              confirm_m_r;
  logic        [           3:0]              confirm_n_r;
  logic        [           7:0]              threshold_r;
  stime_t                                    capture_start_r;
  logic        [           3:0]              count_r;
  logic        [CANDIDATES-1:0][POINT_W-1:0] code_point_r;
  logic        [CANDIDATES-1:0][        7:0] bin_r;
  logic        [    RANK_W-1:0]              rank_r;

  // ESTIMATE
  // A confirmation and a handover start from zero carrier phase and epoch, so
  // the estimate terms are cleared for them and the sums below serve every kind.
  task_e                                     kind_r;
  logic        [   EPOCH_W-1:0]              est_epoch_r;
  logic        [    CHIP_W-1:0]              est_chip_r;
  logic        [          31:0]              est_frac_r;
  logic        [          63:0]              est_carr_r;
  logic        [          31:0]              est_cl_state_r;
  logic        [          19:0]              est_cl_count_r;
  logic        [          31:0]              est_rate_r;
  logic                                      reacq;
  logic                                      handover;
  logic                                      request;

  // A repeated handover follows its own refused load, which has already
  // moved the target out of IDLE, so it skips the target checks.
  logic                                      repeat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      kind_r   <= TASK_CONFIRM;
      repeat_r <= 1'b0;
    end else if (i_start) begin
      kind_r   <= i_kind;
      repeat_r <= i_repeat;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      if (i_kind == TASK_REACQ) begin
        est_epoch_r <= i_estimate.phase.epoch;
        est_carr_r  <= {i_estimate.phase.carr_cycles, i_estimate.phase.carr_frac};
      end else begin
        est_epoch_r <= '0;
        est_carr_r  <= '0;
      end
      est_chip_r     <= i_estimate.phase.chip;
      est_frac_r     <= i_estimate.phase.code_frac;
      est_rate_r     <= i_estimate.phase.carr_rate;
      est_cl_state_r <= i_estimate.phase.cl_state;
      est_cl_count_r <= i_estimate.phase.cl_count;
    end
  end

  assign reacq    = (kind_r == TASK_REACQ);
  assign handover = (kind_r == TASK_HANDOVER);
  assign request  = reacq || handover;

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      id_r            <= i_task.id;
      channel_r       <= i_task.channel;
      band_r          <= i_task.band;
      signal_r        <= i_task.signal_type;
      half_bin_r      <= i_task.half_bin;
      carr_word_r     <= i_task.carr_word;
      code_rate_r     <= i_task.code_rate;
      dwell_r         <= i_task.dwell;
      step_r          <= i_task.step;
      confirm_m_r     <= i_task.confirm_m;
      confirm_n_r     <= i_task.confirm_n;
      threshold_r     <= i_task.confirm_thr;
      capture_start_r <= i_task.start;
      count_r         <= i_task.count;
      code_point_r    <= i_task.cand_points;
      bin_r           <= i_task.cand_bins;
    end
  end

  // CANDIDATE SETUP
  logic        [       POINT_W-1:0]       cand_point;
  logic signed [               7:0]       cand_bin;
  logic        [POINT_W+CHIP_W-1:0]       point_chips;
  logic signed [              48:0]       bin_product;
  logic signed [              49:0]       bin_product_r;
  logic        [POINT_W+CHIP_W-1:0]       point_chips_r;
  logic        [          BINS-1:0][31:0] bin_word_r;
  logic        [              31:0]       carr_base;
  logic                                   setting_bad;
  logic                                   setting_bad_r;
  logic                                   unsupported;
  logic                                   cm_like;  // CM stage followed by the CL stage
  logic        [              21:0]       cl_len_needed;
  logic                                   target_free;
  logic signed [              64:0]       ho_product_r;
  logic        [              31:0]       ho_rate_r;
  logic        [              31:0]       ho_offset;  // L1 Doppler, signed
  logic                                   composite;
  logic        [               1:0]       spacing;
  logic                                   cl;
  logic        [        CHIP_W-1:0]       nco_len;  // composite chips for CM and CL
  logic        [              31:0]       cm_taps_r;
  logic        [              31:0]       cm_init_r;
  logic        [              31:0]       cl_taps_r;
  logic        [              31:0]       cl_init_r;
  logic        [              19:0]       cl_len_r;
  logic        [              31:0]       cl_state;
  logic        [              19:0]       cl_count;
  logic                                   lfsr_ready;  // CL state of the first dwell known
  logic        [              47:0]       code_start_r;
  logic        [          BINS-1:0][31:0] carr_rate_r;
  logic        [        CHIP_W-1:0]       code_len_r;
  logic        [        WORD_W-1:0]       word_count_r;

  assign cand_point = code_point_r[rank_r];
  assign cand_bin = bin_r[rank_r];
  assign point_chips = (POINT_W + CHIP_W)'(cand_point) * (POINT_W + CHIP_W)'(nco_len);
  assign bin_product = 49'(cand_bin) * $signed({9'd0, step_r});
  assign carr_base = handover ? ho_rate_r :
                     carr_word_r + (half_bin_r ? i_glb_cfg.half_bin_word : 32'd0);
  assign unsupported = (kind_r == TASK_CONFIRM) &&
                       ((signal_r != ACQ_PILOT) && (signal_r != ACQ_CM) && (signal_r != ACQ_CL));
  assign cm_like = (signal_r == ACQ_CM);
  assign ho_offset = est_rate_r - i_if_l1;
  assign cl_len_needed = 22'(CL_PERIODS) * 22'(i_code_len);
  assign target_free = (i_target_state == ST_IDLE) || (i_target_state == ST_LOST) || repeat_r;
  assign composite = (signal_r == ACQ_CM) || (signal_r == ACQ_CL);
  assign spacing = composite ? SPACING_COMPOSITE : reacq ? SPACING_REACQ : SPACING_CONFIRM;
  assign cl = (signal_r == ACQ_CL);
  assign nco_len = composite ? i_code_len << 1 : i_code_len;
  assign setting_bad = (confirm_m_r == '0) || (confirm_m_r > confirm_n_r) ||
                       (dwell_r < 32'(DWELL_MIN)) || (request && (code_rate_r == '0)) ||
                       (cm_like && ((dwell_r < 32'(CL_DWELL_MIN)) ||
                                    (cl_len_needed != 22'(i_cl_len))));

  // Bins m-1, m and m+1 take the products (m-1) S, m S and (m+1) S. The
  // products are registered first and the rates formed over the next two states.
  always_ff @(posedge i_clk) begin
    if (state_r == TASK_SETUP) begin
      point_chips_r <= point_chips;
      bin_product_r <= 50'(bin_product);
      code_len_r    <= nco_len;
      cm_taps_r     <= i_cm_taps;
      cm_init_r     <= i_cm_init;
      cl_taps_r     <= i_cl_taps;
      cl_init_r     <= i_cl_init;
      cl_len_r      <= i_cl_len;
      word_count_r  <= WORD_W'((32'(i_code_len) + 32'd31) >> 5);
      setting_bad_r <= setting_bad;
      ho_product_r  <= $signed(ho_offset) * $signed({1'b0, L2_PER_L1});
    end
    if (state_r == TASK_RATES) begin
      ho_rate_r <= i_if_l2 + 32'((ho_product_r + 65'sd2147483648) >>> 32);
    end
    // Candidate h of a handover starts h L1C epochs into the CM period.
    if ((state_r == TASK_RATES) && handover) begin
      code_start_r  <= {1'b0, est_chip_r + (rank_r[0] ? code_len_r >> 1 : '0), est_frac_r};
      bin_word_r[0] <= -step_r[31:0];
      bin_word_r[1] <= '0;
      bin_word_r[2] <= step_r[31:0];
    end else if ((state_r == TASK_RATES) && reacq) begin
      code_start_r  <= {1'b0, est_chip_r, est_frac_r};
      bin_word_r[0] <= -step_r[31:0];
      bin_word_r[1] <= '0;
      bin_word_r[2] <= step_r[31:0];
    end else if (state_r == TASK_RATES) begin
      code_start_r  <= 48'(point_chips_r) << (32 - LOG2_POINTS);
      bin_word_r[0] <= 32'((bin_product_r - $signed({10'd0, step_r})) >>> LOG2_POINTS);
      bin_word_r[1] <= 32'(bin_product_r >>> LOG2_POINTS);
      bin_word_r[2] <= 32'((bin_product_r + $signed({10'd0, step_r})) >>> LOG2_POINTS);
    end
    if (state_r == TASK_WAIT_CODE) begin
      for (int bin = 0; bin < BINS; bin++) begin
        carr_rate_r[bin] <= carr_base + bin_word_r[bin];
      end
    end
  end

  // PROPAGATION
  logic                             prop_start;
  logic                             prop_align_mode;
  logic        [        31:0]       prop_carr_rate;
  logic        [ ALIGN_W-1:0]       prop_align;
  logic        [        31:0]       prop_elapsed;
  logic signed [OFFSET_W-1:0]       prop_offset;
  logic signed [OFFSET_W-1:0]       final_offset;
  logic                             prop_busy;
  logic                             prop_done;
  logic        [ EPOCH_W-1:0]       prop_epoch;
  code_phase_t                      prop_code;
  logic        [        31:0]       prop_carr_cycles;
  logic        [        31:0]       prop_carr_frac;
  stime_t                           start_sample_r;
  stime_t                           load_sample_r;
  stime_t                           prop_target;
  stime_t                           prop_span;
  stime_t                           load_target;
  logic        [  CELL_W-1:0]       best_index;
  stime_t                           dwell_end_r;
  logic                             decide_done;
  logic                             decide_pass;
  logic        [  CELL_W-1:0]       decide_index;
  logic        [   ACC_W-1:0]       decide_i;
  logic        [   ACC_W-1:0]       decide_q;
  logic        [ POWER_W-1:0]       decide_power;
  logic        [  CELL_W-1:0]       final_index;
  logic        [ ROUND_W-1:0]       final_bin;

  // CL STAGE
  // Every cell of the stage sits at the CM stage's load cell and rate.
  logic                             cl_stage_r;
  logic        [  CELL_W-1:0]       cm_cell_r;
  logic        [   BIN_W-1:0]       cm_bin_r;
  logic signed [OFFSET_W-1:0]       cm_offset;
  logic                             place_prop_start;
  stime_t                           place_target;
  stime_t                           next_sample_r;
  logic        [   CELLS-1:0][31:0] bank_state;  // generators placed for the next dwell
  logic        [   CELLS-1:0][19:0] bank_count;

  assign cm_offset = OFFSET_W'($signed({~cm_cell_r[2], cm_cell_r[1:0]})) <<< SPACING_COMPOSITE;

  // A round that completes the count is itself a detection, so its best cell is the load cell.
  assign load_target = dwell_end_r + stime_t'(i_glb_cfg.update_delay);
  assign place_target = next_sample_r + stime_t'(dwell_r);

  always_comb begin
    case (state_r)
      TASK_DWELL:    prop_target = load_target;
      TASK_CL_DWELL: prop_target = place_prop_start ? place_target : load_target;
      TASK_ALIGN:    prop_target = start_sample_r;
      TASK_CL_SETUP: prop_target = i_time + stime_t'(i_start_lead) + stime_t'(CL_START_LEAD);
      default:       prop_target = i_time + stime_t'(i_start_lead);
    endcase
  end

  assign prop_span = prop_target - capture_start_r;
  assign prop_elapsed = prop_span[31:0];
  assign prop_align_mode = (state_r == TASK_WAIT_CODE);
  assign final_offset = OFFSET_W'($signed({~final_index[2], final_index[1:0]}));

  always_comb begin
    if (cl_stage_r) begin
      prop_carr_rate = carr_rate_r[cm_bin_r];
      prop_offset    = cm_offset;
    end else if (state_r == TASK_DWELL) begin
      prop_carr_rate = carr_rate_r[BIN_W'(final_bin)];
      prop_offset    = final_offset <<< spacing;
    end else begin
      prop_carr_rate = carr_rate_r[0];
      prop_offset    = '0;
    end
  end

  mls_verify_prop u_prop (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (prop_start),
      .i_align      (prop_align_mode),
      .i_elapsed    (prop_elapsed),
      .i_code_rate  (code_rate_r),
      .i_carr_rate  (prop_carr_rate),
      .i_code_start (code_start_r),
      .i_offset     (prop_offset),
      .i_code_len   (code_len_r),
      .o_busy       (prop_busy),
      .o_done       (prop_done),
      .o_epoch      (prop_epoch),
      .o_code       (prop_code),
      .o_carr_cycles(prop_carr_cycles),
      .o_carr_frac  (prop_carr_frac),
      .o_align      (prop_align)
  );

  // FRAME CONTROL
  logic                    frame_run;
  logic                    frame_init;
  logic                    frame_first;
  logic                    frame_last;
  logic                    run_r;
  logic                    init_r;
  logic                    first_r;
  logic                    last_r;
  logic                    place_r;
  logic        [     31:0] sample_count_r;
  logic        [BIN_W-1:0] bin_count_r;
  logic        [BIN_W-1:0] frame_bin;
  logic        [     31:0] ctl_rate_r;
  code_phase_t             base_code_r;
  logic        [     31:0] base_carr_r;

  assign frame_init  = ((state_r == TASK_ARM) && (i_time == start_sample_r) && lfsr_ready) ||
                       ((state_r == TASK_CL_ARM) && (i_time == start_sample_r));
  assign frame_run = frame_init || (state_r == TASK_DWELL) || (state_r == TASK_CL_DWELL);
  assign frame_first = frame_init || (sample_count_r == '0);
  assign frame_last = !frame_init && (sample_count_r == dwell_r - 1'b1);
  assign frame_bin = frame_init ? '0 : bin_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r          <= 1'b0;
      init_r         <= 1'b0;
      first_r        <= 1'b0;
      last_r         <= 1'b0;
      place_r        <= 1'b0;
      sample_count_r <= '0;
      bin_count_r    <= '0;
      ctl_rate_r     <= '0;
    end else if (i_tick) begin
      run_r      <= frame_run;
      init_r     <= frame_init;
      first_r    <= frame_run && frame_first;
      last_r     <= frame_run && frame_last;
      place_r    <= frame_run && frame_first && cl_stage_r;
      ctl_rate_r <= cl_stage_r ? carr_rate_r[cm_bin_r] : carr_rate_r[frame_bin];
      if (frame_init) begin
        sample_count_r <= 32'd1;
        bin_count_r    <= '0;
      end else if (frame_run) begin
        sample_count_r <= frame_last ? '0 : sample_count_r + 1'b1;
        if (frame_last) begin
          bin_count_r <= (bin_count_r == BIN_W'(BINS - 1)) ? '0 : bin_count_r + 1'b1;
        end
      end
    end
  end

  always_comb begin
    o_ctl.run            = run_r;
    o_ctl.init           = init_r;
    o_ctl.place          = place_r;
    o_ctl.common_offset  = cl_stage_r;
    o_ctl.dwell_first    = first_r;
    o_ctl.dwell_last     = last_r;
    o_ctl.band           = band_r;
    o_ctl.composite      = composite;
    o_ctl.spacing        = spacing;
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

  // DWELL ENERGY
  band_sample_t                sample;
  logic         [         9:0] sample_energy;
  logic         [ENERGY_W-1:0] energy_sum;
  logic                        bad_sum;
  logic         [ENERGY_W-1:0] energy_r;
  logic                        bad_r;
  logic         [ENERGY_W-1:0] dwell_energy_r;
  logic                        dwell_bad_r;

  assign sample        = (band_r == BAND_L2) ? i_sample.l2 : i_sample.l1;
  assign sample_energy = 10'(sample.i * sample.i) + 10'(sample.q * sample.q);
  assign energy_sum    = (first_r ? '0 : energy_r) + ENERGY_W'(sample_energy);
  assign bad_sum       = (first_r ? 1'b0 : bad_r) || sample.bad;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      energy_r       <= '0;
      bad_r          <= 1'b0;
      dwell_energy_r <= '0;
      dwell_bad_r    <= 1'b0;
      dwell_end_r    <= '0;
    end else if (run_r && (i_frame_cycle == FRAME_W'(1))) begin
      energy_r <= energy_sum;
      bad_r    <= bad_sum;
      if (last_r) begin
        dwell_energy_r <= energy_sum;
        dwell_bad_r    <= bad_sum;
        dwell_end_r    <= i_time;
      end
    end
  end

  // DECISION

  mls_verify_decide u_decide (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_result_valid(i_result_valid),
      .i_result      (i_result),
      .i_energy      (dwell_energy_r),
      .i_threshold   (threshold_r),
      .o_done        (decide_done),
      .o_pass        (decide_pass),
      .o_best_index  (decide_index),
      .o_best_i      (decide_i),
      .o_best_q      (decide_q),
      .o_best_power  (decide_power)
  );

  // ROUND OF THREE BINS OR SWEEP OF TEN DWELLS
  logic                   deciding;
  logic                   round_restart;
  logic                   round_done;
  logic                   success;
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

  assign deciding      = ((state_r == TASK_DWELL) || (state_r == TASK_CL_DWELL)) && decide_done;
  assign round_restart = (state_r == TASK_SETUP) || (state_r == TASK_CL_ENTER);

  mls_verify_tally u_tally (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_restart    (round_restart),
      .i_decided    (deciding),
      .i_sweep      (cl_stage_r),
      .i_dwell_bad  (dwell_bad_r),
      .i_pass       (decide_pass),
      .i_index      (decide_index),
      .i_acc_i      (decide_i),
      .i_acc_q      (decide_q),
      .i_power      (decide_power),
      .i_m          (confirm_m_r),
      .i_n          (confirm_n_r),
      .o_round_done (round_done),
      .o_success    (success),
      .o_failure    (failure),
      .o_final_index(final_index),
      .o_final_bin  (final_bin),
      .o_rounds     (dwells),
      .o_detections (detections),
      .o_bad_rounds (bad_count),
      .o_detect_bits(detect_bits),
      .o_bad_bits   (bad_bits),
      .o_confirmed  (confirmed),
      .o_best_index (best_index),
      .o_best_bin   (best_bin),
      .o_best_cand  (best_cand),
      .o_best_i     (best_i),
      .o_best_q     (best_q)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_sample_r <= '0;
    end else if (round_done) begin
      load_sample_r <= load_target;
    end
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

  // START SAMPLE AND PHASE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_sample_r <= '0;
    end else if (((state_r == TASK_WAIT_CODE) && !i_load_busy) || (state_r == TASK_CL_SETUP)) begin
      start_sample_r <= prop_target;
    end else if ((state_r == TASK_PROP_START) && prop_done) begin
      start_sample_r <= start_sample_r + stime_t'(prop_align);
    end
  end

  always_ff @(posedge i_clk) begin
    if (((state_r == TASK_PROP_BASE) || (state_r == TASK_CL_PROP)) && prop_done) begin
      base_code_r <= prop_code;
      base_carr_r <= prop_carr_frac + est_carr_r[31:0];
    end
  end

  // CL POSITION OF A CL SEARCH
  // The position follows the period starts of the dwells. When the last round
  // is decided it is frozen, and the load count is formed from it.
  logic [EPOCH_W-1:0] target_r;
  logic               target_known_r;
  logic [       31:0] setup_state;
  logic [       19:0] setup_count;
  logic [ CHIP_W-1:0] setup_pair;
  logic               cl_run;
  logic               cl_at_goal;
  logic [EPOCH_W-1:0] cl_epoch;
  logic [ CHIP_W-1:0] cl_pair;
  logic [EPOCH_W-1:0] frozen_epoch_r;
  logic [ CHIP_W-1:0] frozen_pair_r;
  logic [       19:0] frozen_count_r;

  assign cl_run = cl && target_known_r &&
                  ((state_r == TASK_WAIT_CODE) || (state_r == TASK_PROP_START) ||
                   (state_r == TASK_ALIGN) || (state_r == TASK_PROP_BASE) ||
                   (state_r == TASK_FETCH) || (state_r == TASK_ARM) ||
                   ((state_r == TASK_DWELL) && !round_done));
  assign setup_state = reacq ? est_cl_state_r : i_cl_init;
  assign setup_count = reacq ? est_cl_count_r : '0;
  assign setup_pair = reacq ? est_chip_r >> 1 : '0;
  assign lfsr_ready = !cl || cl_at_goal;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      target_known_r <= 1'b0;
    end else if (state_r == TASK_SETUP) begin
      target_known_r <= 1'b0;
    end else if ((state_r == TASK_PROP_BASE) && prop_done) begin
      target_known_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      target_r <= '0;
    end else if (state_r == TASK_SETUP) begin
      target_r <= '0;
    end else if ((state_r == TASK_PROP_BASE) && prop_done) begin
      target_r <= prop_epoch;
    end else if (i_tick && frame_run && frame_last) begin
      target_r <= target_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (round_done) begin
      frozen_epoch_r <= cl_epoch;
      frozen_pair_r  <= cl_pair;
      frozen_count_r <= cl_count;
    end
  end

  mls_verify_lfsr u_lfsr (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_setup      (state_r == TASK_SETUP),
      .i_setup_state(setup_state),
      .i_setup_count(setup_count),
      .i_setup_pair (setup_pair),
      .i_cl         (cl_run),
      .i_cl_taps    (cl_taps_r),
      .i_cl_init    (cl_init_r),
      .i_cl_len     (cl_len_r),
      .i_pairs      (code_len_r >> 1),
      .i_goal_epoch (target_r),
      .o_cl_at_goal (cl_at_goal),
      .o_cl_state   (cl_state),
      .o_cl_count   (cl_count),
      .o_epoch      (cl_epoch),
      .o_pair       (cl_pair)
  );

  // GENERATOR PLACEMENT
  // The stage places the eight generators of a dwell during the dwell before
  // it, one jump per cell, and the bank is read in the first frame of the dwell.
  logic               place_pending;
  logic               place_busy;
  logic               place_ready;
  logic               place_quiet;
  logic [EPOCH_W-1:0] cl_start_epoch;
  logic [ CHIP_W-1:0] pairs;
  logic               place_launch;
  logic               dwell_start;

  assign pairs = code_len_r >> 1;
  assign dwell_start = i_tick && (state_r == TASK_CL_DWELL) && frame_first && !frame_init;
  assign place_launch = (state_r == TASK_CL_DWELL) && run_r && !first_r && !round_done &&
                        !place_pending && !place_busy && !place_ready && !prop_busy;
  assign place_prop_start = place_launch;

  mls_verify_place u_place (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_restart       (state_r == TASK_CL_SETUP),
      .i_first         ((state_r == TASK_CL_PROP) && prop_done),
      .i_next          (place_launch),
      .i_phase_valid   (prop_done),
      .i_epoch         (prop_epoch),
      .i_chip          (prop_code.chip),
      .i_consume       (dwell_start || (frame_init && i_tick)),
      .i_drain         (state_r == TASK_ABORT),
      .i_pairs         (pairs),
      .i_cl_taps       (cl_taps_r),
      .i_cl_init       (cl_init_r),
      .i_cl_len        (cl_len_r),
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
      .o_pending       (place_pending),
      .o_busy          (place_busy),
      .o_ready         (place_ready),
      .o_quiet         (place_quiet),
      .o_start_epoch   (cl_start_epoch),
      .o_state         (bank_state),
      .o_count         (bank_count)
  );

  always_ff @(posedge i_clk) begin
    if (state_r == TASK_CL_SETUP) begin
      next_sample_r <= prop_target;
    end else if (place_launch) begin
      next_sample_r <= place_target;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cl_stage_r <= 1'b0;
    end else if (state_r == TASK_SETUP) begin
      cl_stage_r <= 1'b0;
    end else if (state_r == TASK_CL_ENTER) begin
      cl_stage_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == TASK_CL_ENTER) begin
      cm_cell_r <= best_index;
      cm_bin_r  <= best_bin;
    end
  end

  // LOAD COUNT
  // The CL count at the load is a count at a known period start plus the CM
  // chips to the load chip, reduced by at most a few subtractions of CL_LEN.
  logic [       22:0] load_count_r;
  logic [EPOCH_W-1:0] load_periods;
  logic [        8:0] count_periods;
  logic [       22:0] count_start;
  logic [        3:0] reduce_steps_r;
  logic               step_done;

  assign load_periods = prop_epoch - (cl_stage_r ? cl_start_epoch : frozen_epoch_r);
  assign count_periods = cl_stage_r ? 9'(best_cand) + 9'(load_periods) : 9'(load_periods);
  assign count_start   = 23'(count_periods) * 23'(pairs) + 23'(prop_code.chip >> 1) +
                         (cl_stage_r ? 23'd0 : 23'(frozen_count_r) - 23'(frozen_pair_r));
  assign step_done = !(cl || cl_stage_r) || (load_count_r < 23'(cl_len_r));

  always_ff @(posedge i_clk) begin
    if ((state_r == TASK_PROP_LOAD) && prop_done) begin
      load_count_r   <= count_start;
      reduce_steps_r <= '0;
    end else if ((state_r == TASK_STEP) && !step_done) begin
      load_count_r   <= load_count_r - 23'(cl_len_r);
      reduce_steps_r <= reduce_steps_r + 1'b1;
    end
  end

  // ABORT
  // A stopped task drains its correlators, decision, propagation and jumps
  // before its event, so the group's next task starts clean.
  logic       aborting_r;
  logic [1:0] abort_reason_r;
  logic [1:0] drain_ticks_r;
  logic       load_sent_r;
  logic       abort_held_r;  // an abort that arrived while an event waited
  logic       abort_take;
  logic       drained;

  assign abort_take = (i_abort || abort_held_r) && handover && !aborting_r && !load_sent_r &&
                      (state_r != TASK_IDLE) && (state_r != TASK_EVENT) &&
                      (state_r != TASK_ABORT);
  assign drained = (drain_ticks_r == 2'd3) && !prop_busy && place_quiet && !place_busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aborting_r     <= 1'b0;
      abort_reason_r <= ABORT_PENDING;
      drain_ticks_r  <= '0;
      load_sent_r    <= 1'b0;
      abort_held_r   <= 1'b0;
    end else begin
      if (i_start || abort_take) begin
        abort_held_r <= 1'b0;
      end else if (i_abort && (state_r == TASK_EVENT)) begin
        abort_held_r <= 1'b1;
      end
      if (i_start) begin
        aborting_r  <= 1'b0;
        load_sent_r <= 1'b0;
      end else if (abort_take) begin
        aborting_r     <= 1'b1;
        abort_reason_r <= ABORT_STOPPED;
      end else if (handover && !aborting_r && !target_free &&
                   ((state_r == TASK_SETUP) || (state_r == TASK_LOAD))) begin
        aborting_r     <= 1'b1;
        abort_reason_r <= ABORT_TARGET;
      end
      if (o_load_valid && i_load_grant) begin
        load_sent_r <= 1'b1;
      end
      if (state_r != TASK_ABORT) begin
        drain_ticks_r <= '0;
      end else if (i_tick && (drain_ticks_r != 2'd3)) begin
        drain_ticks_r <= drain_ticks_r + 1'b1;
      end
    end
  end

  // SEQUENCE
  logic start_missed;
  logic last_rank;
  logic target_lost;

  assign start_missed = i_tick && (i_time >= start_sample_r);
  assign last_rank = (4'(rank_r) + 4'd1 >= count_r);
  assign target_lost = handover && !target_free;
  assign prop_start   = ((state_r == TASK_WAIT_CODE) && !i_load_busy) || (state_r == TASK_ALIGN) ||
                        (state_r == TASK_CL_SETUP) || place_prop_start ||
                        (((state_r == TASK_DWELL) || (state_r == TASK_CL_DWELL)) &&
                         (state_nxt == TASK_PROP_LOAD));

  always_comb begin
    state_nxt = state_r;
    case (state_r)
      TASK_IDLE: begin
        if (i_start) begin
          state_nxt = TASK_SETUP;
        end
      end
      TASK_SETUP: begin
        state_nxt = (unsupported || setting_bad || target_lost) ? TASK_EVENT : TASK_RATES;
      end
      TASK_RATES: begin
        state_nxt = TASK_WAIT_CODE;
      end
      TASK_WAIT_CODE: begin
        if (!i_load_busy) begin
          state_nxt = TASK_PROP_START;
        end
      end
      TASK_PROP_START: begin
        if (prop_done) begin
          state_nxt = TASK_ALIGN;
        end
      end
      TASK_ALIGN: begin
        state_nxt = TASK_PROP_BASE;
      end
      TASK_PROP_BASE: begin
        if (prop_done) begin
          state_nxt = TASK_FETCH;
        end
      end
      TASK_FETCH: begin
        if (start_missed) begin
          state_nxt = TASK_WAIT_CODE;
        end else if (cache_full || composite) begin
          state_nxt = TASK_ARM;
        end
      end
      TASK_ARM: begin
        if (i_tick && (i_time == start_sample_r) && lfsr_ready) begin
          state_nxt = TASK_DWELL;
        end else if (start_missed) begin
          state_nxt = TASK_WAIT_CODE;
        end
      end
      TASK_DWELL: begin
        if (round_done && success && cm_like) begin
          state_nxt = TASK_EVENT;
        end else if (round_done && success) begin
          state_nxt = TASK_PROP_LOAD;
        end else if (round_done && failure) begin
          state_nxt = TASK_EVENT;
        end
      end
      TASK_CL_ENTER: begin
        state_nxt = TASK_CL_SETUP;
      end
      TASK_CL_SETUP: begin
        state_nxt = TASK_CL_PROP;
      end
      TASK_CL_PROP: begin
        if (prop_done) begin
          state_nxt = TASK_CL_PLACE;
        end
      end
      TASK_CL_PLACE: begin
        if (place_ready) begin
          state_nxt = TASK_CL_ARM;
        end
      end
      TASK_CL_ARM: begin
        if (i_tick && (i_time == start_sample_r)) begin
          state_nxt = TASK_CL_DWELL;
        end else if (start_missed) begin
          state_nxt = TASK_CL_SETUP;
        end
      end
      TASK_CL_DWELL: begin
        if (round_done && success) begin
          state_nxt = TASK_PROP_LOAD;
        end else if (round_done && failure) begin
          state_nxt = TASK_EVENT;
        end
      end
      TASK_PROP_LOAD: begin
        if (prop_done) begin
          state_nxt = TASK_STEP;
        end
      end
      TASK_STEP: begin
        if (step_done) begin
          state_nxt = TASK_LOAD;
        end
      end
      TASK_LOAD: begin
        if (target_lost) begin
          state_nxt = TASK_EVENT;
        end else if (i_load_grant) begin
          state_nxt = TASK_EVENT;
        end
      end
      TASK_ABORT: begin
        if (drained) begin
          state_nxt = TASK_EVENT;
        end
      end
      TASK_EVENT: begin
        if (i_event_grant) begin
          if (aborting_r) begin
            state_nxt = TASK_IDLE;
          end else if (confirmed && cm_like && !cl_stage_r) begin
            state_nxt = TASK_CL_ENTER;
          end else if (confirmed || unsupported || setting_bad_r || last_rank || cl_stage_r) begin
            state_nxt = TASK_IDLE;
          end else begin
            state_nxt = TASK_SETUP;
          end
        end
      end
      default: begin
        state_nxt = TASK_IDLE;
      end
    endcase
    if (abort_take) begin
      state_nxt = TASK_ABORT;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= TASK_IDLE;
      rank_r  <= '0;
    end else begin
      state_r <= state_nxt;
      if (i_start) begin
        rank_r <= '0;
      end else if ((state_r == TASK_EVENT) && (state_nxt == TASK_SETUP)) begin
        rank_r <= rank_r + 1'b1;
      end
    end
  end

  // STATE LOAD
  // The lane places both generators of an L2C channel from the chip and the
  // CL count, so the load carries no generator state.
  state_load_t             load_r;
  logic        [     63:0] load_carr;
  logic        [BIN_W-1:0] load_bin;

  assign load_carr = {prop_carr_cycles, prop_carr_frac} + est_carr_r;
  assign load_bin  = cl_stage_r ? cm_bin_r : best_bin;

  always_ff @(posedge i_clk) begin
    if ((state_r == TASK_PROP_LOAD) && prop_done) begin
      load_r.channel           <= channel_r;
      load_r.kind              <= kind_r;
      load_r.apply             <= load_sample_r;
      load_r.phase.carr_cycles <= load_carr[63:32];
      load_r.phase.carr_frac   <= load_carr[31:0];
      load_r.phase.carr_rate   <= carr_rate_r[load_bin];
      load_r.phase.epoch       <= prop_epoch + est_epoch_r;
      load_r.phase.chip        <= prop_code.chip;
      load_r.phase.code_frac   <= prop_code.frac;
      load_r.phase.code_rate   <= code_rate_r;
      load_r.phase.chip_mod33  <= prop_code.chip_mod33;
      load_r.phase.sec_index   <= '0;
      load_r.phase.cm_state    <= '0;
      load_r.phase.cl_state    <= '0;
    end
    if (state_r == TASK_STEP) begin
      load_r.phase.cl_count <= (cl || cl_stage_r) ? 20'(load_count_r) : '0;
    end
  end

  assign o_load_valid = (state_r == TASK_LOAD) && !target_lost && !abort_take;
  assign o_load       = load_r;

  // EVENT
  event_code_e event_code;

  always_comb begin
    if (aborting_r) begin
      event_code = EV_HANDOVER_ABORT;
    end else begin
      case (kind_r)
        TASK_REACQ: event_code = EV_REACQ_DONE;
        TASK_HANDOVER:
        event_code = (cl_stage_r || setting_bad_r) ? EV_HANDOVER_DONE : EV_HANDOVER_CM;
        default: event_code = cl_stage_r ? EV_CL_DONE : EV_CONFIRM;
      endcase
    end
  end

  always_comb begin
    o_event = '0;
    o_event.code = event_code;
    o_event.channel = 8'(channel_r);
    if (aborting_r) begin
      o_event.sample  = capture_start_r;
      o_event.args[0] = 32'(abort_reason_r);
    end else begin
      o_event.id = id_r;
      o_event.flags[FLAG_CONFIRMED] = confirmed && (!cl_stage_r || load_sent_r);
      o_event.flags[FLAG_UNSUPPORTED] = unsupported;
      o_event.flags[FLAG_BAD_SETTING] = setting_bad_r;
      o_event.flags[FLAG_BIN_BELOW] = !cl_stage_r && (best_bin == '0);
      o_event.flags[FLAG_BIN_ABOVE] = !cl_stage_r && (best_bin == BIN_W'(BINS - 1));
      o_event.flags[6:4] = rank_r;
      o_event.sample = (unsupported || setting_bad_r) ? capture_start_r : start_sample_r;
      o_event.args[0][3:0] = dwells;
      o_event.args[0][7:4] = detections;
      o_event.args[0][11:8] = bad_count;
      o_event.args[0][14:12] = best_index;
      o_event.args[0][31:16] = cl_stage_r ? 16'(best_cand) : cand_point;
      o_event.args[1][DWELL_MAX-1:0] = detect_bits;
      o_event.args[1][16+:DWELL_MAX] = bad_bits;
      o_event.args[2] = 32'(signed'(best_i));
      o_event.args[3] = 32'(signed'(best_q));
    end
  end

  assign o_event_valid = (state_r == TASK_EVENT);
  assign o_busy        = (state_r != TASK_IDLE) || fetch_inflight;
  assign o_channel     = channel_r;
  assign o_kind        = kind_r;

  logic unused_bits;
  assign unused_bits = ^{i_task, i_estimate, i_glb_cfg, prop_busy, prop_span[63:32], final_bin[ROUND_W-1:BIN_W],
                         cl_state, load_periods[EPOCH_W-1:9]};

`ifndef SYNTHESIS
  property p_start_when_idle;
    @(posedge i_clk) disable iff (!i_rst_n) i_start |-> !o_busy;
  endproperty
  a_start_when_idle :
  assert property (p_start_when_idle);

  property p_elapsed_fits;
    @(posedge i_clk) disable iff (!i_rst_n) prop_start |-> (prop_span[63:32] == '0);
  endproperty
  a_elapsed_fits :
  assert property (p_elapsed_fits);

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

  property p_load_count_near;
    @(posedge i_clk) disable iff (!i_rst_n) (state_r == TASK_STEP) |-> (reduce_steps_r < 4'd4);
  endproperty
  a_load_count_near :
  assert property (p_load_count_near);

  property p_load_after_frozen;
    @(posedge i_clk) disable iff (!i_rst_n)
      (state_r == TASK_PROP_LOAD) && prop_done && cl && !cl_stage_r |->
        (load_periods <= EPOCH_W'(3)) && (count_start[22] == 1'b0);
  endproperty
  a_load_after_frozen :
  assert property (p_load_after_frozen);

  property p_placed_in_time;
    @(posedge i_clk) disable iff (!i_rst_n) dwell_start |-> place_ready;
  endproperty
  a_placed_in_time :
  assert property (p_placed_in_time);

  property p_estimate_chip_in_period;
    @(posedge i_clk) disable iff (!i_rst_n)
      (state_r == TASK_RATES) && request |->
        (est_chip_r < (handover ? code_len_r >> 1 : code_len_r));
  endproperty
  a_estimate_chip_in_period :
  assert property (p_estimate_chip_in_period);

  property p_results_only_while_running;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_result_valid |-> (state_r == TASK_DWELL) || (state_r == TASK_CL_DWELL) || aborting_r;
  endproperty
  a_results_only_while_running :
  assert property (p_results_only_while_running);
`endif

endmodule

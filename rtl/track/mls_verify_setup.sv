// Task fields, search estimate and candidate rates of one correlator group.
module mls_verify_setup
  import mls_pkg::*;
  import mls_verify_pkg::*;
#(
    parameter int unsigned FFT_POINTS = 65536,
    parameter int unsigned RANK_W = 3
) (
    input logic                     i_clk,
    input logic                     i_rst_n,
    input glb_cfg_t                 i_glb_cfg,
    input logic        [CHIP_W-1:0] i_code_len,
    input logic        [      31:0] i_cm_taps,
    input logic        [      31:0] i_cm_init,
    input logic        [      31:0] i_cl_taps,
    input logic        [      31:0] i_cl_init,
    input logic        [      19:0] i_cl_len,
    input chan_state_e              i_target_state,
    input logic        [      31:0] i_if_l1,
    input logic        [      31:0] i_if_l2,

    // TASK
    input logic                       i_start,
    input confirm_task_t              i_task,
    input task_e                      i_kind,
    input stored_est_t                i_estimate,
    input logic                       i_setup,      // first state of a candidate
    input logic                       i_rates,      // state after it
    input logic                       i_wait_code,
    input logic          [RANK_W-1:0] i_rank,

    // KIND
    output task_e o_kind,
    output logic  o_reacq,
    output logic  o_handover,
    output logic  o_target_free,

    // ESTIMATE
    output logic [EPOCH_W-1:0] o_est_epoch,
    output logic [       63:0] o_est_carr,

    // CL ORIGIN
    output logic [      19:0] o_origin_count,  // CL count at the origin
    output logic [CHIP_W-1:0] o_origin_pair,   // CM chip of the origin, subtracted from the goal's

    // TASK FIELDS
    output logic   [        7:0] o_id,
    output chan_t                o_channel,
    output band_e                o_band,
    output logic   [       31:0] o_code_rate,
    output logic   [       31:0] o_dwell,
    output logic   [        3:0] o_confirm_m,
    output logic   [        3:0] o_confirm_n,
    output logic   [SCALE_W-1:0] o_floor_scale,    // threshold times FLOOR_GAIN
    output stime_t               o_capture_start,
    output logic   [        3:0] o_count,
    output logic   [POINT_W-1:0] o_cand_point,
    output logic                 o_unsupported,
    output logic                 o_cm_like,
    output logic                 o_composite,
    output logic                 o_cl,
    output logic                 o_e1,
    output logic   [        1:0] o_spacing,
    output logic                 o_setting_bad,
    output logic                 o_setting_bad_r,

    // CANDIDATE
    output logic [CHIP_W-1:0]       o_code_len,    // composite chips for CM and CL
    output logic [      31:0]       o_cm_taps,
    output logic [      31:0]       o_cm_init,
    output logic [      31:0]       o_cl_taps,
    output logic [      31:0]       o_cl_init,
    output logic [      19:0]       o_cl_len,
    output logic [WORD_W-1:0]       o_word_count,
    output logic [      47:0]       o_code_start,
    output logic [  BINS-1:0][31:0] o_carr_rate
);

  localparam int unsigned LOG2_POINTS = $clog2(FFT_POINTS);
  localparam int unsigned DWELL_MIN = 16;

  // TASK FIELDS
  logic        [           7:0]              id_r;
  chan_t                                     channel_r;
  band_e                                     band_r;
  acq_signal_e                               signal_r;
  logic        [          31:0]              half_bin_word_r;
  logic        [          31:0]              carr_word_r;
  logic        [          31:0]              code_rate_r;
  logic        [          31:0]              dwell_r;
  logic        [          39:0]              step_r;
  logic        [           3:0]              confirm_m_r;
  logic        [           3:0]              confirm_n_r;
  logic        [           7:0]              threshold_r;
  logic        [   SCALE_W-1:0]              floor_scale_r;
  stime_t                                    capture_start_r;
  logic        [           3:0]              count_r;
  logic        [CANDIDATES-1:0][POINT_W-1:0] code_point_r;
  logic        [CANDIDATES-1:0][        7:0] bin_r;

  // ESTIMATE
  // A confirmation and a handover start from zero carrier phase and epoch, so
  // the estimate terms are cleared for them and the sums of the task serve every kind.
  task_e                                     kind_r;
  logic        [   EPOCH_W-1:0]              est_epoch_r;
  logic        [    CHIP_W-1:0]              est_chip_r;
  logic        [          31:0]              est_frac_r;
  logic        [          63:0]              est_carr_r;
  logic        [          19:0]              est_cl_count_r;
  logic        [          19:0]              cl_chip_r;
  logic        [          31:0]              est_rate_r;
  logic                                      reacq;
  logic                                      handover;
  logic                                      request;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      kind_r <= TASK_CONFIRM;
    end else if (i_start) begin
      kind_r <= i_kind;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      if (i_kind == TASK_REACQ) begin
        est_epoch_r <= i_estimate.epoch;
        est_carr_r  <= {i_estimate.carr_cycles, i_estimate.carr_frac};
      end else begin
        est_epoch_r <= '0;
        est_carr_r  <= '0;
      end
      est_chip_r     <= i_estimate.chip;
      est_frac_r     <= i_estimate.code_frac;
      est_rate_r     <= i_estimate.carr_rate;
      est_cl_count_r <= i_estimate.cl_count;
    end
  end

  assign reacq    = (kind_r == TASK_REACQ);
  assign handover = (kind_r == TASK_HANDOVER);
  assign request  = reacq || handover;

  // An E1C job's capture holds two code periods, and each confirmation dwell one.
  logic [31:0] task_dwell;

  assign task_dwell = ((i_kind == TASK_CONFIRM) && (i_task.signal_type == ACQ_E1C)) ?
                      i_task.dwell >> 1 : i_task.dwell;

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      id_r            <= i_task.id;
      channel_r       <= i_task.channel;
      band_r          <= i_task.band;
      signal_r        <= i_task.signal_type;
      half_bin_word_r <= i_task.half_bin_word;
      carr_word_r     <= i_task.carr_word;
      code_rate_r     <= i_task.code_rate;
      dwell_r         <= task_dwell;
      step_r          <= i_task.step;
      confirm_m_r     <= i_task.confirm_m;
      confirm_n_r     <= i_task.confirm_n;
      threshold_r     <= i_task.confirm_thr;
      cl_chip_r       <= i_task.cl_chip;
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
  logic signed [              64:0]       ho_product_r;
  logic        [              31:0]       ho_rate_r;
  logic        [              31:0]       ho_offset;  // L1 Doppler, signed
  logic                                   composite;
  logic                                   e1;
  logic        [       POINT_W-1:0]       e1_point;  // twice the point, modulo the point count
  logic        [        CHIP_W-1:0]       nco_len;
  logic        [              31:0]       cm_taps_r;
  logic        [              31:0]       cm_init_r;
  logic        [              31:0]       cl_taps_r;
  logic        [              31:0]       cl_init_r;
  logic        [              19:0]       cl_len_r;
  logic        [              47:0]       code_start_r;
  logic        [          BINS-1:0][31:0] carr_rate_r;
  logic        [        CHIP_W-1:0]       code_len_r;
  logic        [        WORD_W-1:0]       word_count_r;

  assign cand_point = code_point_r[i_rank];
  assign cand_bin = bin_r[i_rank];
  assign e1_point = POINT_W'(cand_point << 1) & POINT_W'(FFT_POINTS - 1);
  assign point_chips = (POINT_W + CHIP_W)'(e1 ? e1_point : cand_point) *
                       (POINT_W + CHIP_W)'(nco_len);
  assign bin_product = 49'(cand_bin) * $signed({9'd0, step_r});
  assign carr_base = handover ? ho_rate_r : carr_word_r + half_bin_word_r;
  // The job queue refuses E1C on L2, so this guards a job that bypassed it.
  assign unsupported = (kind_r == TASK_CONFIRM) && e1 && (band_r == BAND_L2);
  assign cm_like = (signal_r == ACQ_CM);
  assign ho_offset = est_rate_r - i_if_l1;
  assign cl_len_needed = 22'(CL_PERIODS) * 22'(i_code_len);
  assign composite = (signal_r == ACQ_CM) || (signal_r == ACQ_CL);
  assign e1 = (signal_r == ACQ_E1C);
  assign nco_len = composite ? i_code_len << 1 : i_code_len;
  assign setting_bad = (confirm_m_r == '0) || (confirm_m_r > confirm_n_r) ||
                       (dwell_r < 32'(DWELL_MIN)) || (request && (code_rate_r == '0)) ||
                       (cm_like && ((dwell_r < 32'(CL_DWELL_MIN)) ||
                                    (cl_len_needed != 22'(i_cl_len))));

  // Bins m-1, m and m+1 take the products (m-1) S, m S and (m+1) S. The
  // products are registered first and the rates formed over the next two states.
  always_ff @(posedge i_clk) begin
    if (i_setup) begin
      point_chips_r <= point_chips;
      bin_product_r <= 50'(bin_product);
      code_len_r <= nco_len;
      cm_taps_r <= i_cm_taps;
      cm_init_r <= i_cm_init;
      cl_taps_r <= i_cl_taps;
      cl_init_r <= i_cl_init;
      cl_len_r <= i_cl_len;
      word_count_r <= WORD_W'((32'(i_code_len) + 32'd31) >> 5);
      setting_bad_r <= setting_bad;
      // The E1C replica has a mean square of 5/2, and t/2 rounds down.
      floor_scale_r <= SCALE_W'(FLOOR_GAIN) *
                       (e1 ? (SCALE_W'(threshold_r) << 1) + SCALE_W'(threshold_r >> 1) :
                             SCALE_W'(threshold_r));
      ho_product_r <= $signed(ho_offset) * $signed({1'b0, L2_PER_L1});
    end
    if (i_rates) begin
      ho_rate_r <= i_if_l2 + 32'((ho_product_r + 65'sd2147483648) >>> 32);
    end
    // Candidate h of a handover starts h L1C epochs into the CM period.
    if (i_rates && handover) begin
      code_start_r  <= {1'b0, est_chip_r + (i_rank[0] ? code_len_r >> 1 : '0), est_frac_r};
      bin_word_r[0] <= -step_r[31:0];
      bin_word_r[1] <= '0;
      bin_word_r[2] <= step_r[31:0];
    end else if (i_rates && reacq) begin
      code_start_r  <= {1'b0, est_chip_r, est_frac_r};
      bin_word_r[0] <= -step_r[31:0];
      bin_word_r[1] <= '0;
      bin_word_r[2] <= step_r[31:0];
    end else if (i_rates) begin
      code_start_r  <= 48'(point_chips_r) << (32 - LOG2_POINTS);
      bin_word_r[0] <= 32'((bin_product_r - $signed({10'd0, step_r})) >>> LOG2_POINTS);
      bin_word_r[1] <= 32'(bin_product_r >>> LOG2_POINTS);
      bin_word_r[2] <= 32'((bin_product_r + $signed({10'd0, step_r})) >>> LOG2_POINTS);
    end
    if (i_wait_code) begin
      for (int bin = 0; bin < BINS; bin++) begin
        carr_rate_r[bin] <= carr_base + bin_word_r[bin];
      end
    end
  end

  // CL ORIGIN
  // A CL search places its generator from the CL count at an origin CM chip.
  // A reacquisition takes the estimate's chip and count. A CL job takes the
  // replica's start at cl_chip, which Q counts as CM chip 0, or as the first
  // CM chip of the next period for a candidate in the upper half of the points.
  assign o_origin_count = reacq ? est_cl_count_r : cl_chip_r;
  assign o_origin_pair  = reacq ? est_chip_r >> 1 :
                          (cand_point >= POINT_W'(FFT_POINTS / 2)) ? i_code_len : '0;

  // OUTPUTS
  assign o_kind = kind_r;
  assign o_reacq = reacq;
  assign o_handover = handover;
  assign o_target_free = (i_target_state == ST_IDLE) || (i_target_state == ST_LOST);
  assign o_est_epoch = est_epoch_r;
  assign o_est_carr = est_carr_r;
  assign o_id = id_r;
  assign o_channel = channel_r;
  assign o_band = band_r;
  assign o_code_rate = code_rate_r;
  assign o_dwell = dwell_r;
  assign o_confirm_m = confirm_m_r;
  assign o_confirm_n = confirm_n_r;
  assign o_floor_scale = floor_scale_r;
  assign o_capture_start = capture_start_r;
  assign o_count = count_r;
  assign o_cand_point = cand_point;
  assign o_unsupported = unsupported;
  assign o_cm_like = cm_like;
  assign o_composite = composite;
  assign o_cl = (signal_r == ACQ_CL);
  assign o_e1 = e1;
  assign o_spacing = composite ? SPACING_COMPOSITE : reacq ? SPACING_REACQ : SPACING_CONFIRM;
  assign o_setting_bad = setting_bad;
  assign o_setting_bad_r = setting_bad_r;
  assign o_code_len = code_len_r;
  assign o_cm_taps = cm_taps_r;
  assign o_cm_init = cm_init_r;
  assign o_cl_taps = cl_taps_r;
  assign o_cl_init = cl_init_r;
  assign o_cl_len = cl_len_r;
  assign o_word_count = word_count_r;
  assign o_code_start = code_start_r;
  assign o_carr_rate = carr_rate_r;

  logic unused_bits;
  // Only the dispatch reads the sample and the code rate of the estimate. Every
  // other field is read here, so lint reports a stored field that nothing reads.
  assign unused_bits = ^{i_task, i_estimate.sample, i_estimate.code_rate, i_glb_cfg};

`ifndef SYNTHESIS
  property p_estimate_chip_in_period;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_rates && request |-> (est_chip_r < (handover ? code_len_r >> 1 : code_len_r));
  endproperty
  a_estimate_chip_in_period :
  assert property (p_estimate_chip_in_period);
`endif

endmodule

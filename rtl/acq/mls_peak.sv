// Peak search over the streamed last pass of every bin of an acquisition job.
module mls_peak
  import mls_pkg::*;
  import mls_acq_pkg::*;
#(
    parameter int unsigned FFT_POINTS = 65536,
    parameter int unsigned CHANNELS   = MAX_CHANNELS
) (
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    input  logic                                    i_valid,
    input  logic                                    i_job_start,
    input  logic                                    i_bin_start,
    input  logic                                    i_bin_end,
    input  logic                                    i_job_end,
    input  logic signed [         7:0]              i_bin,
    input  logic        [         7:0]              i_exponent,
    input  logic        [         3:0][       15:0] i_data,
    input  logic        [         3:0][POINT_W-1:0] i_tau,
    input  acq_job_t                                i_job,
    input  stime_t                                  i_start_time,
    input  logic                                    i_capture_bad,
    input  logic                                    i_aborted,
    input  logic        [        31:0]              i_saturated,
    output logic                                    o_busy,
    output logic        [CHANNELS-1:0]              o_code_busy,
    output logic                                    o_result_valid,
    input  logic                                    i_result_ready,
    output acq_result_t                             o_result,
    output logic                                    o_cand_valid,
    input  logic                                    i_cand_ready,
    output acq_result_t                             o_cand,
    output acq_job_t                                o_cand_job
);

  localparam int unsigned LISTS = 4;
  localparam int unsigned KEY_W = 25;
  localparam int unsigned LOG_POINTS = $clog2(FFT_POINTS);
  localparam logic [POINT_W-1:0] TAU_MASK = POINT_W'(FFT_POINTS - 1);
  localparam logic [POINT_W-1:0] HALF_MASK = POINT_W'(FFT_POINTS / 2 - 1);
  localparam int unsigned END_DELAY = 4;  // stream end to final lists and floor
  localparam int unsigned FLOOR_LHS_W = 16 + 9 + LOG_POINTS + 8;
  localparam int unsigned FLOOR_RHS_W = 16 + 64;
  localparam int unsigned WIDE_W = FLOOR_LHS_W + FLOOR_RHS_W + 2;

  // INPUT STAGE
  logic                    in_valid_r;
  logic                    in_job_start_r;
  logic                    in_bin_start_r;
  logic                    in_bin_end_r;
  logic                    in_job_end_r;
  logic [6:0]              in_exponent_r;
  logic [7:0]              in_bin_r;
  logic [3:0][       15:0] in_data_r;
  logic [3:0][POINT_W-1:0] in_tau_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r     <= 1'b0;
      in_job_start_r <= 1'b0;
      in_bin_start_r <= 1'b0;
      in_bin_end_r   <= 1'b0;
      in_job_end_r   <= 1'b0;
    end else begin
      in_valid_r     <= i_valid;
      in_job_start_r <= i_valid && i_job_start;
      in_bin_start_r <= i_valid && i_bin_start;
      in_bin_end_r   <= i_valid && i_bin_end;
      in_job_end_r   <= i_job_end;
    end
  end

  always_ff @(posedge i_clk) begin
    in_exponent_r <= i_exponent[6:0];
    in_bin_r      <= i_bin;
    in_data_r     <= i_data;
    in_tau_r      <= i_tau & {4{TAU_MASK}};
  end

  // JOB CONTEXT
  acq_job_t               job_r;
  stime_t                 start_time_r;
  logic                   capture_bad_r;
  logic                   aborted_r;
  logic     [POINT_W-1:0] window_r;
  logic     [  POINT_W:0] window_far_r;
  logic     [POINT_W-1:0] tau_mask_r;
  logic                   half;  // E1C job, lags below N/2 only
  logic     [  POINT_W:0] period;

  logic     [       31:0] saturated_r;

  always_ff @(posedge i_clk) begin
    if (i_valid || i_job_end) begin
      job_r         <= i_job;
      start_time_r  <= i_start_time;
      capture_bad_r <= i_capture_bad;
      aborted_r     <= i_aborted;
      saturated_r   <= i_saturated;
    end
  end

  assign half   = job_r.signal_type == ACQ_E1C;
  assign period = half ? (POINT_W + 1)'(FFT_POINTS / 2) : (POINT_W + 1)'(FFT_POINTS);

  always_ff @(posedge i_clk) begin
    window_r   <= job_r.window;
    tau_mask_r <= half ? HALF_MASK : TAU_MASK;
    if ({1'b0, job_r.window} >= period) begin
      window_far_r <= '0;
    end else begin
      window_far_r <= period - {1'b0, job_r.window};
    end
  end

  // POWER
  logic                    pw_valid_r;
  logic                    pw_job_start_r;
  logic                    pw_bin_start_r;
  logic                    pw_bin_end_r;
  logic                    pw_job_end_r;
  logic [7:0]              pw_exponent_r;
  logic [7:0]              pw_bin_r;
  logic [3:0][       15:0] pw_power_r;
  logic [3:0][POINT_W-1:0] pw_tau_r;
  logic [3:0]              pw_keep_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pw_valid_r     <= 1'b0;
      pw_job_start_r <= 1'b0;
      pw_bin_start_r <= 1'b0;
      pw_bin_end_r   <= 1'b0;
      pw_job_end_r   <= 1'b0;
    end else begin
      pw_valid_r     <= in_valid_r;
      pw_job_start_r <= in_job_start_r;
      pw_bin_start_r <= in_bin_start_r;
      pw_bin_end_r   <= in_bin_end_r;
      pw_job_end_r   <= in_job_end_r;
    end
  end

  always_ff @(posedge i_clk) begin
    pw_exponent_r <= {in_exponent_r[6:0], 1'b0};
    pw_bin_r      <= in_bin_r;
    pw_tau_r      <= in_tau_r;
    for (int i = 0; i < LISTS; i++) begin
      pw_keep_r[i] <= !half || !in_tau_r[i][LOG_POINTS-1];
    end
    for (int i = 0; i < LISTS; i++) begin
      logic signed [ 7:0] re;
      logic signed [ 7:0] im;
      logic signed [15:0] re_sq;
      logic signed [15:0] im_sq;
      re    = in_data_r[i][15:8];
      im    = in_data_r[i][7:0];
      re_sq = re * re;
      im_sq = im * im;
      pw_power_r[i] <= unsigned'(re_sq) + unsigned'(im_sq);
    end
  end

  // COMPARISON KEY
  // The key is the power as a float with the exponent above a left-aligned
  // mantissa, so P 4^E orders exactly by one unsigned compare. Zero stays 0.
  logic                     key_valid_r;
  logic                     key_job_start_r;
  logic                     key_bin_start_r;
  logic                     key_bin_end_r;
  logic                     key_job_end_r;
  logic [ 7:0]              key_exponent_r;
  logic [ 7:0]              key_bin_r;
  logic [ 3:0][       15:0] key_power_r;
  logic [ 3:0][POINT_W-1:0] key_tau_r;
  logic [ 3:0][  KEY_W-1:0] key_r;
  logic [ 3:0]              key_keep_r;
  logic [17:0]              key_sum_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      key_valid_r     <= 1'b0;
      key_job_start_r <= 1'b0;
      key_bin_start_r <= 1'b0;
      key_bin_end_r   <= 1'b0;
      key_job_end_r   <= 1'b0;
    end else begin
      key_valid_r     <= pw_valid_r;
      key_job_start_r <= pw_job_start_r;
      key_bin_start_r <= pw_bin_start_r;
      key_bin_end_r   <= pw_bin_end_r;
      key_job_end_r   <= pw_job_end_r;
    end
  end

  always_ff @(posedge i_clk) begin
    key_exponent_r <= pw_exponent_r;
    key_bin_r <= pw_bin_r;
    key_power_r <= pw_power_r;
    key_tau_r <= pw_tau_r;
    key_keep_r <= pw_keep_r;
    key_sum_r <= 18'(pw_keep_r[0] ? pw_power_r[0] : '0) + 18'(pw_keep_r[1] ? pw_power_r[1] : '0) +
                 18'(pw_keep_r[2] ? pw_power_r[2] : '0) + 18'(pw_keep_r[3] ? pw_power_r[3] : '0);
    for (int i = 0; i < LISTS; i++) begin
      logic [ 4:0] lead;
      logic [15:0] mantissa;
      lead     = '0;
      mantissa = '0;
      for (int b = 0; b < 16; b++) begin
        if (pw_power_r[i][b]) begin
          lead     = 5'(b + 1);
          mantissa = pw_power_r[i] << (15 - b);
        end
      end
      if (lead == '0) begin
        key_r[i] <= '0;
      end else begin
        key_r[i] <= {9'(pw_exponent_r) + 9'(lead), mantissa};
      end
    end
  end

  // CANDIDATE LISTS
  logic                                          merge_done;
  logic [LISTS-1:0][CANDIDATES-1:0]              list_valid;
  logic [LISTS-1:0][CANDIDATES-1:0][  KEY_W-1:0] list_key;
  logic [LISTS-1:0][CANDIDATES-1:0][POINT_W-1:0] list_tau;
  logic [LISTS-1:0][CANDIDATES-1:0][       15:0] list_power;
  logic [LISTS-1:0][CANDIDATES-1:0][        7:0] list_exponent;
  logic [LISTS-1:0][CANDIDATES-1:0][        7:0] list_bin;

  for (genvar l = 0; l < LISTS; l++) begin : g_list
    mls_peak_list #(
        .FFT_POINTS(FFT_POINTS),
        .DEPTH     (CANDIDATES),
        .KEY_W     (KEY_W)
    ) u_list (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_window    (window_r),
        .i_window_far(window_far_r),
        .i_tau_mask  (tau_mask_r),
        .i_clear     (key_job_start_r || merge_done),
        .i_valid     (key_valid_r && key_keep_r[l]),
        .i_key       (key_r[l]),
        .i_tau       (key_tau_r[l]),
        .i_power     (key_power_r[l]),
        .i_exponent  (key_exponent_r),
        .i_bin       (key_bin_r),
        .o_valid     (list_valid[l]),
        .o_key       (list_key[l]),
        .o_tau       (list_tau[l]),
        .o_power     (list_power[l]),
        .o_exponent  (list_exponent[l]),
        .o_bin       (list_bin[l])
    );
  end

  // FLOOR SUM
  logic        ratio_done;
  logic [31:0] bin_sum_r;
  logic        bin_done_r;
  logic [31:0] bin_total_r;
  logic [ 7:0] bin_exponent_r;
  logic [ 7:0] ref_exponent_r;
  logic        aligned_valid_r;
  logic [63:0] aligned_r;
  logic [63:0] floor_sum_r;
  logic [31:0] bin_total;

  assign bin_total = key_bin_start_r ? 32'(key_sum_r) : bin_sum_r + 32'(key_sum_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bin_done_r      <= 1'b0;
      aligned_valid_r <= 1'b0;
    end else begin
      bin_done_r      <= key_valid_r && key_bin_end_r;
      aligned_valid_r <= bin_done_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (key_valid_r) begin
      bin_sum_r <= bin_total;
    end
    if (key_valid_r && key_bin_end_r) begin
      bin_total_r    <= bin_total;
      bin_exponent_r <= key_exponent_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_exponent_r <= '0;
    end else if (key_valid_r && key_job_start_r) begin
      ref_exponent_r <= key_exponent_r;
    end else if (ratio_done) begin
      ref_exponent_r <= '0;
    end
  end

  // Align the bin sum to the first bin, saturating left shifts.
  always_ff @(posedge i_clk) begin
    logic [ 7:0] up;
    logic [ 7:0] down;
    logic [95:0] wide;
    up   = bin_exponent_r - ref_exponent_r;
    down = ref_exponent_r - bin_exponent_r;
    wide = {64'd0, bin_total_r} << up[6:0];
    if (bin_exponent_r >= ref_exponent_r) begin
      if ((bin_total_r != '0) && ((up >= 8'd64) || (wide[95:64] != '0))) begin
        aligned_r <= '1;
      end else begin
        aligned_r <= wide[63:0];
      end
    end else if (down >= 8'd32) begin
      aligned_r <= '0;
    end else begin
      aligned_r <= 64'(bin_total_r >> down[4:0]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      floor_sum_r <= '0;
    end else if (key_valid_r && key_job_start_r) begin
      floor_sum_r <= '0;
    end else if (ratio_done) begin
      floor_sum_r <= '0;
    end else if (aligned_valid_r) begin
      floor_sum_r <= (floor_sum_r + aligned_r < floor_sum_r) ? '1 : floor_sum_r + aligned_r;
    end
  end

  // JOB END
  logic [ END_DELAY-1:0]              end_pipe_r;
  logic                               merge_busy;
  logic [           3:0]              merge_count;
  logic [CANDIDATES-1:0][POINT_W-1:0] merge_tau;
  logic [CANDIDATES-1:0][       15:0] merge_power;
  logic [CANDIDATES-1:0][        7:0] merge_exponent;
  logic [CANDIDATES-1:0][        7:0] merge_bin;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      end_pipe_r <= '0;
    end else begin
      end_pipe_r <= {end_pipe_r[END_DELAY-2:0], key_job_end_r};
    end
  end

  mls_peak_merge #(
      .FFT_POINTS(FFT_POINTS),
      .LISTS     (LISTS),
      .DEPTH     (CANDIDATES),
      .KEY_W     (KEY_W)
  ) u_merge (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (end_pipe_r[END_DELAY-1]),
      .i_window    (window_r),
      .i_window_far(window_far_r),
      .i_tau_mask  (tau_mask_r),
      .i_valid     (list_valid),
      .i_key       (list_key),
      .i_tau       (list_tau),
      .i_power     (list_power),
      .i_exponent  (list_exponent),
      .i_bin       (list_bin),
      .o_busy      (merge_busy),
      .o_done      (merge_done),
      .o_count     (merge_count),
      .o_tau       (merge_tau),
      .o_power     (merge_power),
      .o_exponent  (merge_exponent),
      .o_bin       (merge_bin)
  );

  // RATIO TESTS
  // Each test compares lhs 4^d against rhs with the shift put on one side and
  // clamped past the other side's width, which keeps the comparison exact.
  ratio_state_e                         ratio_state_r;
  logic         [           15:0]       peak_power_r;
  logic         [            7:0]       peak_exponent_r;
  logic         [           15:0]       second_power_r;
  logic         [            7:0]       second_exponent_r;
  logic         [            3:0][31:0] floor_part_r;
  logic         [FLOOR_LHS_W-1:0]       floor_lhs_r;
  logic         [FLOOR_RHS_W-1:0]       floor_rhs_r;
  logic         [           23:0]       second_lhs_r;
  logic         [           31:0]       second_rhs_r;
  logic signed  [            9:0]       floor_shift_r;
  logic signed  [            9:0]       second_shift_r;
  logic         [     WIDE_W-1:0]       floor_wide_lhs_r;
  logic         [     WIDE_W-1:0]       floor_wide_rhs_r;
  logic         [     WIDE_W-1:0]       second_wide_lhs_r;
  logic         [     WIDE_W-1:0]       second_wide_rhs_r;

  function automatic logic [2*WIDE_W-1:0] scale_pair(
      input logic [WIDE_W-1:0] lhs, input logic [WIDE_W-1:0] rhs, input logic signed [9:0] shift,
      input logic [9:0] lhs_limit, input logic [9:0] rhs_limit);
    logic [9:0] amount;
    if (shift >= 0) begin
      amount = (shift > lhs_limit) ? lhs_limit : shift;
      return {lhs << amount, rhs};
    end
    amount = (-shift > rhs_limit) ? rhs_limit : -shift;
    return {lhs, rhs << amount};
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ratio_state_r <= RT_IDLE;
    end else begin
      unique case (ratio_state_r)
        RT_IDLE:    if (merge_done) ratio_state_r <= RT_PRODUCT;
        RT_PRODUCT: ratio_state_r <= RT_SUM;
        RT_SUM:     ratio_state_r <= RT_SHIFT;
        RT_SHIFT:   ratio_state_r <= RT_COMPARE;
        RT_COMPARE: ratio_state_r <= RT_IDLE;
        default:    ratio_state_r <= RT_IDLE;
      endcase
    end
  end

  assign ratio_done = ratio_state_r == RT_COMPARE;

  always_ff @(posedge i_clk) begin
    if (merge_done) begin
      peak_power_r      <= (merge_count >= 4'd1) ? merge_power[0] : '0;
      peak_exponent_r   <= (merge_count >= 4'd1) ? merge_exponent[0] : '0;
      second_power_r    <= (merge_count >= 4'd2) ? merge_power[1] : '0;
      second_exponent_r <= (merge_count >= 4'd2) ? merge_exponent[1] : '0;
    end

    if (ratio_state_r == RT_PRODUCT) begin
      for (int q = 0; q < 4; q++) begin
        floor_part_r[q] <= job_r.thr_floor * floor_sum_r[16*q+:16];
      end
      // An E1C job counts N/2 points per bin.
      if (half) begin
        floor_lhs_r <= (FLOOR_LHS_W'(peak_power_r) * FLOOR_LHS_W'(job_r.bin_count)) << (LOG_POINTS + 7);
      end else begin
        floor_lhs_r <= (FLOOR_LHS_W'(peak_power_r) * FLOOR_LHS_W'(job_r.bin_count)) << (LOG_POINTS + 8);
      end
      second_lhs_r   <= {peak_power_r, 8'd0};
      second_rhs_r   <= job_r.thr_second * second_power_r;
      floor_shift_r  <= 10'(peak_exponent_r) - 10'(ref_exponent_r);
      second_shift_r <= 10'(peak_exponent_r) - 10'(second_exponent_r);
    end

    if (ratio_state_r == RT_SUM) begin
      floor_rhs_r <= FLOOR_RHS_W'(floor_part_r[0]) + (FLOOR_RHS_W'(floor_part_r[1]) << 16) +
                     (FLOOR_RHS_W'(floor_part_r[2]) << 32) + (FLOOR_RHS_W'(floor_part_r[3]) << 48);
    end

    if (ratio_state_r == RT_SHIFT) begin
      {floor_wide_lhs_r, floor_wide_rhs_r} <= scale_pair(
          WIDE_W'(floor_lhs_r),
          WIDE_W'(floor_rhs_r),
          floor_shift_r,
          10'(FLOOR_RHS_W + 1),
          10'(FLOOR_LHS_W + 1)
      );
      {second_wide_lhs_r, second_wide_rhs_r} <= scale_pair(
          WIDE_W'(second_lhs_r), WIDE_W'(second_rhs_r), second_shift_r, 10'd33, 10'd25
      );
    end
  end

  // RESULT HAND-OFF
  logic        result_valid_r;
  logic        cand_valid_r;
  acq_result_t result_r;
  acq_job_t    cand_job_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      result_valid_r <= 1'b0;
      cand_valid_r   <= 1'b0;
    end else begin
      if (ratio_done) begin
        result_valid_r <= 1'b1;
        cand_valid_r   <= job_r.confirm && !aborted_r;
      end else begin
        if (i_result_ready) begin
          result_valid_r <= 1'b0;
        end
        if (i_cand_ready) begin
          cand_valid_r <= 1'b0;
        end
      end
    end
  end

  // An aborted job reports its id, channel and the aborted flag only, because its capture
  // start and sums may belong to an earlier job or to no capture at all.
  always_ff @(posedge i_clk) begin
    if (ratio_done) begin
      result_r         <= '0;
      result_r.id      <= job_r.id;
      result_r.channel <= job_r.channel;
      result_r.aborted <= aborted_r;
      if (!aborted_r) begin
        result_r.start          <= start_time_r;
        result_r.capture_bad    <= capture_bad_r;
        result_r.pass_floor     <= floor_wide_lhs_r >= floor_wide_rhs_r;
        result_r.pass_second    <= second_wide_lhs_r >= second_wide_rhs_r;
        result_r.count          <= merge_count;
        result_r.floor_sum      <= floor_sum_r;
        result_r.floor_exponent <= ref_exponent_r;
        result_r.saturated      <= saturated_r;
        for (int k = 0; k < CANDIDATES; k++) begin
          result_r.cands[k] <= 64'({
            (POINT_W'(0) - merge_tau[k]) & TAU_MASK, merge_bin[k], merge_exponent[k], merge_power[k]
          });
        end
      end
      cand_job_r <= job_r;
    end
  end

  // BUSY FROM JOB END TO HAND-OFF
  logic  pending;
  chan_t pending_channel;

  assign pending = i_job_end || in_job_end_r || pw_job_end_r || key_job_end_r || (|end_pipe_r) ||
                   merge_busy || merge_done || (ratio_state_r != RT_IDLE) || result_valid_r || cand_valid_r;
  assign pending_channel = i_job_end ? i_job.channel : job_r.channel;

  always_comb begin
    o_code_busy = '0;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      o_code_busy[channel] = pending && (32'(pending_channel) == channel);
    end
  end

  assign o_busy         = pending;
  assign o_result_valid = result_valid_r;
  assign o_result       = result_r;
  assign o_cand_valid   = cand_valid_r;
  assign o_cand         = result_r;
  assign o_cand_job     = cand_job_r;

`ifndef SYNTHESIS
  a_no_start_while_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_valid && i_job_start) |-> !pending);
  a_result_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_result_valid && !i_result_ready) |=> (o_result_valid && $stable(
      o_result
  )));
  a_cand_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_cand_valid && !i_cand_ready) |=> (o_cand_valid && $stable(
      o_cand
  )));
  a_exponent_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !i_exponent[7]);
  a_merge_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) merge_busy |-> !key_valid_r);
`endif

endmodule

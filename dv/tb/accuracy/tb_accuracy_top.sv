// FFT engine and peak search joined as in the top level, with the job and result by field name.
module tb_accuracy_top
  import mls_pkg::*;
#(
    parameter int unsigned FFT_POINTS = 16384
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    // JOB
    input  logic                      i_job_valid,
    output logic                      o_job_ready,
    input  logic        [        7:0] i_job_id,
    input  logic signed [        7:0] i_job_bin_first,
    input  logic        [        8:0] i_job_bin_count,
    input  logic        [       15:0] i_job_window,
    input  logic        [        1:0] i_job_signal,
    // CAPTURE AND REPLICA WORDS
    output logic                      o_cap_start,
    input  logic                      i_cap_done,
    input  logic                      i_cap_wr_valid,
    input  logic        [POINT_W-1:0] i_cap_wr_addr,
    input  logic        [       15:0] i_cap_wr_data,
    output logic                      o_rep_start,
    input  logic                      i_rep_done,
    input  logic                      i_rep_wr_valid,
    input  logic        [POINT_W-1:0] i_rep_wr_addr,
    input  logic        [       15:0] i_rep_wr_data,
    // RESULT
    output logic                      o_result_valid,
    output logic        [        7:0] o_result_id,
    output logic                      o_result_aborted,
    output logic        [        3:0] o_result_count,
    output logic        [       31:0] o_result_saturated,
    output logic        [       63:0] o_floor_sum,
    output logic        [        7:0] o_floor_exponent,
    output logic        [POINT_W-1:0] o_peak_code_point,
    output logic signed [        7:0] o_peak_bin,
    output logic        [        7:0] o_peak_exponent,
    output logic        [       15:0] o_peak_power,
    output logic        [POINT_W-1:0] o_second_code_point,
    output logic signed [        7:0] o_second_bin,
    output logic        [        7:0] o_second_exponent,
    output logic        [       15:0] o_second_power,
    output logic                      o_busy
);

  // JOB DESCRIPTOR
  acq_job_t job;

  always_comb begin
    job             = '0;
    job.id          = i_job_id;
    job.bin_first   = i_job_bin_first;
    job.bin_count   = i_job_bin_count;
    job.window      = i_job_window;
    job.signal_type = acq_signal_e'(i_job_signal);
  end

  // FFT ENGINE
  acq_job_t                                    cap_job;
  acq_job_t                                    rep_job;
  acq_job_t                                    pk_job;
  logic                                        pk_valid;
  logic                                        pk_job_start;
  logic                                        pk_bin_start;
  logic                                        pk_bin_end;
  logic                                        pk_job_end;
  logic signed [             7:0]              pk_bin;
  logic        [             7:0]              pk_exponent;
  logic        [             3:0][       15:0] pk_data;
  logic        [             3:0][POINT_W-1:0] pk_tau;
  stime_t                                      pk_start_time;
  logic                                        pk_capture_bad;
  logic                                        pk_aborted;
  logic        [            31:0]              pk_saturated;
  logic                                        pk_busy;
  logic        [MAX_CHANNELS-1:0]              code_busy;
  logic        [MAX_CHANNELS-1:0]              peak_code_busy;
  logic        [            31:0]              bin_cycles;
  logic        [            31:0]              search_cycles;

  mls_fft #(
      .FFT_POINTS(FFT_POINTS),
      .CHANNELS  (MAX_CHANNELS)
  ) u_fft (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_job_valid     (i_job_valid),
      .o_job_ready     (o_job_ready),
      .i_job           (job),
      .i_abort         (1'b0),
      .o_cap_start     (o_cap_start),
      .o_cap_job       (cap_job),
      .i_cap_done      (i_cap_done),
      .i_cap_bad       (1'b0),
      .i_cap_start_time('0),
      .i_cap_wr_valid  (i_cap_wr_valid),
      .i_cap_wr_addr   (i_cap_wr_addr),
      .i_cap_wr_data   (i_cap_wr_data),
      .o_rep_start     (o_rep_start),
      .o_rep_job       (rep_job),
      .i_rep_done      (i_rep_done),
      .i_rep_wr_valid  (i_rep_wr_valid),
      .i_rep_wr_addr   (i_rep_wr_addr),
      .i_rep_wr_data   (i_rep_wr_data),
      .o_pk_valid      (pk_valid),
      .o_pk_job_start  (pk_job_start),
      .o_pk_bin_start  (pk_bin_start),
      .o_pk_bin_end    (pk_bin_end),
      .o_pk_job_end    (pk_job_end),
      .o_pk_bin        (pk_bin),
      .o_pk_exponent   (pk_exponent),
      .o_pk_data       (pk_data),
      .o_pk_tau        (pk_tau),
      .o_pk_job        (pk_job),
      .o_pk_start_time (pk_start_time),
      .o_pk_capture_bad(pk_capture_bad),
      .o_pk_aborted    (pk_aborted),
      .o_pk_saturated  (pk_saturated),
      .i_pk_busy       (pk_busy),
      .o_busy          (o_busy),
      .o_code_busy     (code_busy),
      .o_bin_cycles    (bin_cycles),
      .o_search_cycles (search_cycles)
  );

  // PEAK SEARCH
  acq_result_t result;
  acq_result_t cand;
  acq_job_t    cand_job;
  logic        cand_valid;

  mls_peak #(
      .FFT_POINTS(FFT_POINTS)
  ) u_peak (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_valid       (pk_valid),
      .i_job_start   (pk_job_start),
      .i_bin_start   (pk_bin_start),
      .i_bin_end     (pk_bin_end),
      .i_job_end     (pk_job_end),
      .i_bin         (pk_bin),
      .i_exponent    (pk_exponent),
      .i_data        (pk_data),
      .i_tau         (pk_tau),
      .i_job         (pk_job),
      .i_start_time  (pk_start_time),
      .i_capture_bad (pk_capture_bad),
      .i_aborted     (pk_aborted),
      .i_saturated   (pk_saturated),
      .o_busy        (pk_busy),
      .o_code_busy   (peak_code_busy),
      .o_result_valid(o_result_valid),
      .i_result_ready(1'b1),
      .o_result      (result),
      .o_cand_valid  (cand_valid),
      .i_cand_ready  (1'b1),
      .o_cand        (cand),
      .o_cand_job    (cand_job)
  );

  // RESULT FIELDS
  candidate_t peak;
  candidate_t second;

  assign peak                = candidate_t'(result.cands[0][$bits(candidate_t)-1:0]);
  assign second              = candidate_t'(result.cands[1][$bits(candidate_t)-1:0]);
  assign o_result_id         = result.id;
  assign o_result_aborted    = result.aborted;
  assign o_result_count      = result.count;
  assign o_result_saturated  = result.saturated;
  assign o_floor_sum         = result.floor_sum;
  assign o_floor_exponent    = result.floor_exponent;
  assign o_peak_code_point   = peak.code_point;
  assign o_peak_bin          = peak.bin;
  assign o_peak_exponent     = peak.exponent;
  assign o_peak_power        = peak.power;
  assign o_second_code_point = second.code_point;
  assign o_second_bin        = second.bin;
  assign o_second_exponent   = second.exponent;
  assign o_second_power      = second.power;

  logic unused_bits;
  assign unused_bits = ^{
    cap_job, rep_job, code_busy, peak_code_busy, bin_cycles, search_cycles, cand, cand_job, cand_valid, result
  };

endmodule

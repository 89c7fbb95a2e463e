// Acquisition chain of capture, replica, FFT engine and peak search for the full-size search bench.
module tb_search_top
  import mls_pkg::*;
#(
    parameter int unsigned FFT_POINTS = 65536,
    parameter int unsigned CHANNELS   = 4,
    parameter int unsigned CODE_CHIPS = 10230
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    // JOB
    input  logic               i_job_valid,
    output logic               o_job_ready,
    input  logic        [31:0] i_carr_word,
    input  logic        [31:0] i_code_rate,
    input  logic        [31:0] i_dwell,
    input  logic        [39:0] i_step,
    input  logic        [ 8:0] i_bin_count,
    input  logic signed [ 7:0] i_bin_first,
    input  logic        [ 2:0] i_cap_shift,
    input  logic        [15:0] i_window,
    input  logic        [14:0] i_code_len,
    input  logic        [ 1:0] i_signal,
    // SAMPLES AND CODE
    input  logic               i_tick,
    input  stime_t             i_time,
    input  level_t             i_sample_i,
    input  level_t             i_sample_q,
    input  logic               i_code_we,
    input  logic        [ 8:0] i_code_addr,
    input  logic        [31:0] i_code_data,
    // RESULT
    input  logic               i_result_ready,
    output logic               o_result_valid,
    output logic        [ 3:0] o_result_count,
    output logic        [63:0] o_result_peak,
    output logic        [31:0] o_result_saturated,
    output logic        [63:0] o_result_floor,
    // PROGRESS
    output logic               o_cap_done,
    output stime_t             o_cap_start_time,
    output logic               o_bin_end,
    output logic               o_job_end,
    output logic        [31:0] o_bin_cycles,
    output logic        [31:0] o_search_cycles,
    output logic               o_busy
);

  localparam int unsigned CODE_WORDS = 512;

  // SETTINGS
  acq_job_t     job;
  glb_cfg_t     glb_cfg;
  chan_cfg_t    chan_cfg   [CHANNELS];
  sample_pair_t sample;

  always_comb begin
    job             = '0;
    job.id          = 8'd1;
    job.channel     = '0;
    job.band        = BAND_L1;
    job.signal_type = acq_signal_e'(i_signal);
    job.cap_shift   = i_cap_shift;
    job.carr_word   = i_carr_word;
    job.code_rate   = i_code_rate;
    job.dwell       = i_dwell;
    job.step        = i_step;
    job.bin_count   = i_bin_count;
    job.bin_first   = i_bin_first;
    job.window      = i_window;
    job.thr_floor   = 16'd256;
    job.thr_second  = 16'd256;

    glb_cfg            = '0;
    glb_cfg.tmboc_mask = 33'h0_2000_0051;
    glb_cfg.band_enable = 2'b01;

    for (int channel = 0; channel < CHANNELS; channel++) begin
      chan_cfg[channel]          = '0;
      chan_cfg[channel].code_len = i_code_len;
    end

    sample         = '0;
    sample.l1.i    = i_sample_i;
    sample.l1.q    = i_sample_q;
  end

  // CODE MEMORY
  logic       [31:0] code_words    [CODE_WORDS];
  logic              cr_valid;
  logic              cr_lane;
  code_addr_t        cr_addr;
  logic              cr_rvalid_r;
  code_word_t        cr_rdata_r;

  always_ff @(posedge i_clk) begin
    if (i_code_we) begin
      code_words[i_code_addr] <= i_code_data;
    end
    cr_rvalid_r      <= i_rst_n && cr_valid;
    cr_rdata_r.pilot <= code_words[cr_addr.word];
    cr_rdata_r.data  <= '0;
  end

  // CHAIN
  logic               cap_start;
  acq_job_t           cap_job;
  logic               cap_done;
  logic               cap_bad;
  stime_t             cap_start_time;
  logic               cap_wr_valid;
  logic [POINT_W-1:0] cap_wr_addr;
  logic [       15:0] cap_wr_data;
  logic               cap_busy;
  logic               rep_start;
  acq_job_t           rep_job;
  logic               rep_done;
  logic               rep_busy;
  logic               rep_wr_valid;
  logic [POINT_W-1:0] rep_wr_addr;
  logic [       15:0] rep_wr_data;
  logic               pk_valid;
  logic               pk_job_start;
  logic               pk_bin_start;
  logic               pk_bin_end;
  logic               pk_job_end;
  logic signed [7:0]  pk_bin;
  logic [7:0]         pk_exponent;
  logic [3:0][15:0]   pk_data;
  logic [3:0][POINT_W-1:0] pk_tau;
  acq_job_t           pk_job;
  stime_t             pk_start_time;
  logic               pk_capture_bad;
  logic               pk_aborted;
  logic [31:0]        pk_saturated;
  logic               pk_busy;
  logic [CHANNELS-1:0] fft_code_busy;
  logic [CHANNELS-1:0] peak_code_busy;
  logic               fft_busy;
  acq_result_t        result;
  logic               cand_valid;
  acq_result_t        cand;
  acq_job_t           cand_job;

  mls_acq_capture #(
      .FFT_POINTS(FFT_POINTS)
  ) u_capture (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_tick      (i_tick),
      .i_time      (i_time),
      .i_sample    (sample),
      .i_glb_cfg   (glb_cfg),
      .i_start     (cap_start),
      .i_job       (cap_job),
      .i_abort     (1'b0),
      .o_busy      (cap_busy),
      .o_done      (cap_done),
      .o_bad       (cap_bad),
      .o_start_time(cap_start_time),
      .o_wr_valid  (cap_wr_valid),
      .o_wr_addr   (cap_wr_addr),
      .o_wr_data   (cap_wr_data)
  );

  mls_replica #(
      .FFT_POINTS(FFT_POINTS),
      .CHANNELS  (CHANNELS),
      .CODE_CHIPS(CODE_CHIPS)
  ) u_replica (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_glb_cfg  (glb_cfg),
      .i_chan_cfg (chan_cfg),
      .i_start    (rep_start),
      .i_job      (rep_job),
      .i_abort    (1'b0),
      .i_load_busy('0),
      .o_busy     (rep_busy),
      .o_done     (rep_done),
      .o_cr_valid (cr_valid),
      .i_cr_ready (1'b1),
      .o_cr_lane  (cr_lane),
      .o_cr_addr  (cr_addr),
      .i_cr_rvalid(cr_rvalid_r),
      .i_cr_rdata (cr_rdata_r),
      .o_wr_valid (rep_wr_valid),
      .o_wr_addr  (rep_wr_addr),
      .o_wr_data  (rep_wr_data)
  );

  mls_fft #(
      .FFT_POINTS(FFT_POINTS),
      .CHANNELS  (CHANNELS)
  ) u_fft (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_job_valid     (i_job_valid),
      .o_job_ready     (o_job_ready),
      .i_job           (job),
      .i_abort         (1'b0),
      .o_cap_start     (cap_start),
      .o_cap_job       (cap_job),
      .i_cap_done      (cap_done),
      .i_cap_bad       (cap_bad),
      .i_cap_start_time(cap_start_time),
      .i_cap_wr_valid  (cap_wr_valid),
      .i_cap_wr_addr   (cap_wr_addr),
      .i_cap_wr_data   (cap_wr_data),
      .o_rep_start     (rep_start),
      .o_rep_job       (rep_job),
      .i_rep_done      (rep_done),
      .i_rep_wr_valid  (rep_wr_valid),
      .i_rep_wr_addr   (rep_wr_addr),
      .i_rep_wr_data   (rep_wr_data),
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
      .o_busy          (fft_busy),
      .o_code_busy     (fft_code_busy),
      .o_bin_cycles    (o_bin_cycles),
      .o_search_cycles (o_search_cycles)
  );

  mls_peak #(
      .FFT_POINTS(FFT_POINTS),
      .CHANNELS  (CHANNELS)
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
      .i_result_ready(i_result_ready),
      .o_result      (result),
      .o_cand_valid  (cand_valid),
      .i_cand_ready  (1'b1),
      .o_cand        (cand),
      .o_cand_job    (cand_job)
  );

  assign o_result_count     = result.count;
  assign o_result_peak      = result.cands[0];
  assign o_result_saturated = result.saturated;
  assign o_result_floor     = result.floor_sum;
  assign o_cap_done         = cap_done;
  assign o_cap_start_time   = cap_start_time;
  assign o_bin_end          = pk_bin_end;
  assign o_job_end          = pk_job_end;
  assign o_busy             = fft_busy || cap_busy || rep_busy || pk_busy;

  logic unused_bits;
  assign unused_bits = ^{cr_lane, fft_code_busy, peak_code_busy, cand_valid, cand, cand_job};

endmodule

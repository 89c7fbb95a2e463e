// Testbench wrapper of mls_fft that packs the job descriptor from named fields.
module tb_fft_top
  import mls_pkg::*;
#(
    parameter int unsigned FFT_POINTS = 1024
) (
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    input  logic                                        i_job_valid,
    output logic                                        o_job_ready,
    input  logic        [             7:0]              i_job_id,
    input  logic        [      CHAN_W-1:0]              i_job_channel,
    input  logic                                        i_job_reuse,
    input  logic signed [             7:0]              i_job_bin_first,
    input  logic        [             8:0]              i_job_bin_count,
    input  logic                                        i_abort,
    output logic                                        o_cap_start,
    output logic        [             7:0]              o_cap_job_id,
    input  logic                                        i_cap_done,
    input  logic                                        i_cap_bad,
    input  stime_t                                      i_cap_start_time,
    input  logic                                        i_cap_wr_valid,
    input  logic        [     POINT_W-1:0]              i_cap_wr_addr,
    input  logic        [            15:0]              i_cap_wr_data,
    output logic                                        o_rep_start,
    output logic        [             7:0]              o_rep_job_id,
    input  logic                                        i_rep_done,
    input  logic                                        i_rep_wr_valid,
    input  logic        [     POINT_W-1:0]              i_rep_wr_addr,
    input  logic        [            15:0]              i_rep_wr_data,
    output logic                                        o_pk_valid,
    output logic                                        o_pk_job_start,
    output logic                                        o_pk_bin_start,
    output logic                                        o_pk_bin_end,
    output logic                                        o_pk_job_end,
    output logic signed [             7:0]              o_pk_bin,
    output logic        [             7:0]              o_pk_exponent,
    output logic        [             3:0][       15:0] o_pk_data,
    output logic        [             3:0][POINT_W-1:0] o_pk_tau,
    output logic        [             7:0]              o_pk_job_id,
    output stime_t                                      o_pk_start_time,
    output logic                                        o_pk_capture_bad,
    output logic                                        o_pk_aborted,
    output logic        [            31:0]              o_pk_saturated,
    input  logic                                        i_pk_busy,
    output logic                                        o_busy,
    output logic        [MAX_CHANNELS-1:0]              o_code_busy,
    output logic        [            31:0]              o_bin_cycles,
    output logic        [            31:0]              o_search_cycles
);

  acq_job_t job;
  acq_job_t cap_job;
  acq_job_t rep_job;
  acq_job_t pk_job;

  always_comb begin
    job               = '0;
    job.id            = i_job_id;
    job.channel       = i_job_channel;
    job.reuse_capture = i_job_reuse;
    job.bin_first     = i_job_bin_first;
    job.bin_count     = i_job_bin_count;
  end

  assign o_cap_job_id = cap_job.id;
  assign o_rep_job_id = rep_job.id;
  assign o_pk_job_id  = pk_job.id;

  mls_fft #(
      .FFT_POINTS(FFT_POINTS),
      .CHANNELS  (MAX_CHANNELS)
  ) u_fft (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_job_valid     (i_job_valid),
      .o_job_ready     (o_job_ready),
      .i_job           (job),
      .i_abort         (i_abort),
      .o_cap_start     (o_cap_start),
      .o_cap_job       (cap_job),
      .i_cap_done      (i_cap_done),
      .i_cap_bad       (i_cap_bad),
      .i_cap_start_time(i_cap_start_time),
      .i_cap_wr_valid  (i_cap_wr_valid),
      .i_cap_wr_addr   (i_cap_wr_addr),
      .i_cap_wr_data   (i_cap_wr_data),
      .o_rep_start     (o_rep_start),
      .o_rep_job       (rep_job),
      .i_rep_done      (i_rep_done),
      .i_rep_wr_valid  (i_rep_wr_valid),
      .i_rep_wr_addr   (i_rep_wr_addr),
      .i_rep_wr_data   (i_rep_wr_data),
      .o_pk_valid      (o_pk_valid),
      .o_pk_job_start  (o_pk_job_start),
      .o_pk_bin_start  (o_pk_bin_start),
      .o_pk_bin_end    (o_pk_bin_end),
      .o_pk_job_end    (o_pk_job_end),
      .o_pk_bin        (o_pk_bin),
      .o_pk_exponent   (o_pk_exponent),
      .o_pk_data       (o_pk_data),
      .o_pk_tau        (o_pk_tau),
      .o_pk_job        (pk_job),
      .o_pk_start_time (o_pk_start_time),
      .o_pk_capture_bad(o_pk_capture_bad),
      .o_pk_aborted    (o_pk_aborted),
      .o_pk_saturated  (o_pk_saturated),
      .i_pk_busy       (i_pk_busy),
      .o_busy          (o_busy),
      .o_code_busy     (o_code_busy),
      .o_bin_cycles    (o_bin_cycles),
      .o_search_cycles (o_search_cycles)
  );

  logic unused_job_bits;
  assign unused_job_bits = ^{cap_job, rep_job, pk_job};

endmodule

// FFT engine of the code-phase search, with the job sequencer, buffer roles and pass pipeline.
module mls_fft
  import mls_pkg::*;
  import mls_acq_pkg::*;
#(
    parameter int unsigned FFT_POINTS = 65536,
    parameter int unsigned CHANNELS   = MAX_CHANNELS
) (
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    // JOBS
    input  logic                                    i_job_valid,
    output logic                                    o_job_ready,
    input  acq_job_t                                i_job,
    input  logic                                    i_abort,
    // CAPTURE
    output logic                                    o_cap_start,
    output acq_job_t                                o_cap_job,
    input  logic                                    i_cap_done,
    input  logic                                    i_cap_bad,
    input  stime_t                                  i_cap_start_time,
    input  logic                                    i_cap_wr_valid,
    input  logic        [ POINT_W-1:0]              i_cap_wr_addr,
    input  logic        [        15:0]              i_cap_wr_data,
    // REPLICA
    output logic                                    o_rep_start,
    output acq_job_t                                o_rep_job,
    input  logic                                    i_rep_done,
    input  logic                                    i_rep_wr_valid,
    input  logic        [ POINT_W-1:0]              i_rep_wr_addr,
    input  logic        [        15:0]              i_rep_wr_data,
    // PEAK SEARCH STREAM
    output logic                                    o_pk_valid,
    output logic                                    o_pk_job_start,
    output logic                                    o_pk_bin_start,
    output logic                                    o_pk_bin_end,
    output logic                                    o_pk_job_end,
    output logic signed [         7:0]              o_pk_bin,
    output logic        [         7:0]              o_pk_exponent,
    output logic        [         3:0][       15:0] o_pk_data,
    output logic        [         3:0][POINT_W-1:0] o_pk_tau,
    output acq_job_t                                o_pk_job,
    output stime_t                                  o_pk_start_time,
    output logic                                    o_pk_capture_bad,
    output logic                                    o_pk_aborted,
    output logic        [        31:0]              o_pk_saturated,
    input  logic                                    i_pk_busy,
    // STATUS
    output logic                                    o_busy,
    output logic        [CHANNELS-1:0]              o_code_busy,
    output logic        [        31:0]              o_bin_cycles,
    output logic        [        31:0]              o_search_cycles
);

  localparam int unsigned LOG2N = $clog2(FFT_POINTS);
  localparam int unsigned RADIX = 4;
  localparam int unsigned BUFFERS = 4;
  localparam int unsigned WORD_W = 16;
  localparam int unsigned TW_W = 16;
  localparam int unsigned SHIFT_W = 4;
  localparam int unsigned LQ_W = 4;
  localparam int unsigned EXP_W = 8;
  localparam bit ODD = (LOG2N % 2) == 1;
  localparam int unsigned READ_LATENCY = 2;  // bank register, lane register
  localparam int unsigned TWIDDLE_LATENCY = 3;
  localparam int unsigned TWIDDLE_LEAD = 3;  // twiddles enter the butterfly three cycles after data
  localparam int unsigned BUTTERFLY_LATENCY = 7;
  localparam int unsigned PIPE_LATENCY = READ_LATENCY + BUTTERFLY_LATENCY;
  localparam int unsigned TWIDDLE_DELAY = READ_LATENCY + TWIDDLE_LEAD - TWIDDLE_LATENCY;
  localparam logic signed [TW_W-1:0] UNITY = TW_W'(16384);

  localparam int unsigned ENERGY_W = LOG2N + 16;
  localparam int unsigned COUNT_W = 32;

  // Frequency to buffer position of a forward spectrum, by digit reversal.
  function automatic logic [LOG2N-1:0] position_of(input logic [LOG2N-1:0] frequency);
    localparam int unsigned DIGITS = LOG2N / 2;
    logic [LOG2N-1:0] position;
    position = '0;
    if (ODD) begin
      position[LOG2N-1] = frequency[0];
      for (int d = 0; d < DIGITS; d++) begin
        position[2*(DIGITS-1-d)+:2] = frequency[1+2*d+:2];
      end
    end else begin
      for (int d = 0; d < DIGITS; d++) begin
        position[2*(DIGITS-1-d)+:2] = frequency[2*d+:2];
      end
    end
    return position;
  endfunction

  // SEQUENCER
  acq_job_t                                job;
  stime_t                                  start_time;
  logic                                    capture_bad;
  logic                                    cap_taken;
  fft_buf_t                                cap_buf;
  fft_buf_t                                rep_buf;
  logic        [BUFFERS-1:0]               max_clear;
  logic        [BUFFERS-1:0][         8:0] buf_max;
  logic        [BUFFERS-1:0][ENERGY_W-1:0] buf_energy;
  logic                                    pass_start;
  logic                                    pass_busy;
  logic                                    cfg_radix2;
  logic                                    cfg_fused;
  logic                                    cfg_stream;
  logic                                    cfg_first_bin;
  logic                                    cfg_last_bin;
  logic        [   LQ_W-1:0]               cfg_quarter;
  logic        [SHIFT_W-1:0]               cfg_shift;
  logic        [  LOG2N-1:0]               cfg_rotation;
  fft_buf_t                                cfg_src_a;
  fft_buf_t                                cfg_src_b;
  fft_buf_t                                cfg_dst;
  logic signed [        7:0]               cfg_bin;
  logic        [  EXP_W-1:0]               cfg_exponent;
  logic                                    abort_job;
  logic                                    aborted;
  logic                                    stream_bin_end;
  logic                                    stream_job_end;

  mls_fft_seq #(
      .FFT_POINTS  (FFT_POINTS),
      .CHANNELS    (CHANNELS),
      .PIPE_LATENCY(PIPE_LATENCY)
  ) u_seq (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_job_valid     (i_job_valid),
      .o_job_ready     (o_job_ready),
      .i_job           (i_job),
      .i_abort         (i_abort),
      .o_job           (job),
      .o_cap_start     (o_cap_start),
      .i_cap_done      (i_cap_done),
      .i_cap_bad       (i_cap_bad),
      .i_cap_start_time(i_cap_start_time),
      .o_cap_taken     (cap_taken),
      .o_cap_buf       (cap_buf),
      .o_start_time    (start_time),
      .o_capture_bad   (capture_bad),
      .o_rep_start     (o_rep_start),
      .i_rep_done      (i_rep_done),
      .o_rep_buf       (rep_buf),
      .i_buf_max       (buf_max),
      .i_buf_energy    (buf_energy),
      .o_max_clear     (max_clear),
      .o_pass_start    (pass_start),
      .i_pass_busy     (pass_busy),
      .o_radix2        (cfg_radix2),
      .o_fused         (cfg_fused),
      .o_stream        (cfg_stream),
      .o_first_bin     (cfg_first_bin),
      .o_last_bin      (cfg_last_bin),
      .o_quarter       (cfg_quarter),
      .o_shift         (cfg_shift),
      .o_rotation      (cfg_rotation),
      .o_src_a         (cfg_src_a),
      .o_src_b         (cfg_src_b),
      .o_dst           (cfg_dst),
      .o_bin           (cfg_bin),
      .o_exponent      (cfg_exponent),
      .i_pk_busy       (i_pk_busy),
      .i_job_end       (stream_job_end),
      .o_flush         (abort_job),
      .o_aborted       (aborted),
      .o_busy          (o_busy),
      .o_code_busy     (o_code_busy)
  );


  // ADDRESS GENERATOR
  logic                        gen_valid;
  logic                        gen_first;
  logic                        gen_last;
  logic [RADIX-1:0][LOG2N-1:0] gen_point;
  logic [RADIX-1:0][LOG2N-1:0] gen_rotated;
  logic [RADIX-1:0][     15:0] gen_exponent;

  mls_fft_pass #(
      .FFT_POINTS(FFT_POINTS)
  ) u_pass (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_start       (pass_start),
      .i_flush       (abort_job),
      .i_radix2      (cfg_radix2),
      .i_quarter_log2(cfg_quarter),
      .i_rotation    (cfg_rotation),
      .o_busy        (pass_busy),
      .o_valid       (gen_valid),
      .o_first       (gen_first),
      .o_last        (gen_last),
      .o_point       (gen_point),
      .o_rotated     (gen_rotated),
      .o_exponent    (gen_exponent)
  );

  // BUFFERS
  logic [BUFFERS-1:0]                         rd_valid;
  logic [BUFFERS-1:0][ RADIX-1:0][ LOG2N-1:0] rd_point;
  logic [BUFFERS-1:0][ RADIX-1:0][WORD_W-1:0] rd_data;
  logic [BUFFERS-1:0]                         wr_valid;
  logic [BUFFERS-1:0]                         ld_valid;
  logic [BUFFERS-1:0][ LOG2N-1:0]             ld_point;
  logic [BUFFERS-1:0][WORD_W-1:0]             ld_data;
  logic                                       out_write;
  logic [  RADIX-1:0][ LOG2N-1:0]             out_point;
  logic [  RADIX-1:0][WORD_W-1:0]             out_data;
  logic [2*RADIX-1:0]                         out_saturated;
  logic                                       out_valid;

  // The fused pass indexes X and R by frequency, which the forward passes left digit-reversed.
  logic [  RADIX-1:0][ LOG2N-1:0]             x_position;
  logic [  RADIX-1:0][ LOG2N-1:0]             r_position;

  always_comb begin
    for (int lane = 0; lane < RADIX; lane++) begin
      x_position[lane] = position_of(gen_rotated[lane]);
      r_position[lane] = position_of(gen_point[lane]);
    end
  end

  always_comb begin
    for (int b = 0; b < BUFFERS; b++) begin
      rd_valid[b] = gen_valid && ((fft_buf_t'(b) == cfg_src_a) || (cfg_fused && (fft_buf_t'(b) == cfg_src_b)));
      if (!cfg_fused) begin
        rd_point[b] = gen_point;
      end else if (fft_buf_t'(b) == cfg_src_a) begin
        rd_point[b] = x_position;
      end else begin
        rd_point[b] = r_position;
      end
      wr_valid[b] = out_write && (fft_buf_t'(b) == cfg_dst);
      ld_valid[b] = 1'b0;
      ld_point[b] = '0;
      ld_data[b]  = '0;
      if (i_cap_wr_valid && (fft_buf_t'(b) == cap_buf)) begin
        ld_valid[b] = 1'b1;
        ld_point[b] = i_cap_wr_addr[LOG2N-1:0];
        ld_data[b]  = i_cap_wr_data;
      end
      if (i_rep_wr_valid && (fft_buf_t'(b) == rep_buf)) begin
        ld_valid[b] = 1'b1;
        ld_point[b] = i_rep_wr_addr[LOG2N-1:0];
        ld_data[b]  = i_rep_wr_data;
      end
    end
  end

  for (genvar b = 0; b < BUFFERS; b++) begin : g_buffer
    mls_fft_buffer #(
        .FFT_POINTS(FFT_POINTS)
    ) u_buffer (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_rd_valid (rd_valid[b]),
        .i_rd_point (rd_point[b]),
        .o_rd_data  (rd_data[b]),
        .i_wr_valid (wr_valid[b]),
        .i_wr_point (out_point),
        .i_wr_data  (out_data),
        .i_ld_valid (ld_valid[b]),
        .i_ld_point (ld_point[b]),
        .i_ld_data  (ld_data[b]),
        .i_max_clear(max_clear[b]),
        .o_max      (buf_max[b]),
        .o_energy   (buf_energy[b])
    );
  end

  // TWIDDLES
  logic [TWIDDLE_DELAY-1:0][RADIX-1:0][15:0] exponent_d;
  logic [        RADIX-1:0][ TW_W-1:0]       twiddle_re;
  logic [        RADIX-1:0][ TW_W-1:0]       twiddle_im;

  always_ff @(posedge i_clk) begin
    exponent_d[0] <= gen_exponent;
    for (int stage = 1; stage < TWIDDLE_DELAY; stage++) begin
      exponent_d[stage] <= exponent_d[stage-1];
    end
  end

  assign twiddle_re[0] = UNITY;
  assign twiddle_im[0] = '0;

  for (genvar lane = 1; lane < RADIX; lane++) begin : g_twiddle
    mls_fft_twiddle u_twiddle (
        .i_clk     (i_clk),
        .i_exponent(exponent_d[TWIDDLE_DELAY-1][lane]),
        .o_re      (twiddle_re[lane]),
        .o_im      (twiddle_im[lane])
    );
  end

  logic unused_bits;
  assign unused_bits = ^{gen_exponent[0], i_cap_wr_addr, i_rep_wr_addr};

  // BUTTERFLY
  mls_fft_butterfly u_butterfly (
      .i_clk       (i_clk),
      .i_fused     (cfg_fused),
      .i_radix2    (cfg_radix2),
      .i_shift     (cfg_shift),
      .i_a         (rd_data[cfg_src_a]),
      .i_b         (rd_data[cfg_src_b]),
      .i_twiddle_re(twiddle_re),
      .i_twiddle_im(twiddle_im),
      .o_y         (out_data),
      .o_saturated (out_saturated)
  );

  // WRITE-BACK AND STREAM
  logic [RADIX-1:0][LOG2N-1:0] pk_tau;

  mls_fft_stream #(
      .FFT_POINTS(FFT_POINTS),
      .LATENCY   (PIPE_LATENCY)
  ) u_stream (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_flush       (abort_job),
      .i_aborted     (aborted),
      .i_stream      (cfg_stream),
      .i_first_bin   (cfg_first_bin),
      .i_last_bin    (cfg_last_bin),
      .i_bin         (cfg_bin),
      .i_exponent    (cfg_exponent),
      .i_valid       (gen_valid),
      .i_first       (gen_first),
      .i_last        (gen_last),
      .i_point       (gen_point),
      .i_data        (out_data),
      .o_valid       (out_valid),
      .o_write       (out_write),
      .o_write_point (out_point),
      .o_bin_end     (stream_bin_end),
      .o_job_end     (stream_job_end),
      .o_pk_valid    (o_pk_valid),
      .o_pk_job_start(o_pk_job_start),
      .o_pk_bin_start(o_pk_bin_start),
      .o_pk_bin_end  (o_pk_bin_end),
      .o_pk_job_end  (o_pk_job_end),
      .o_pk_aborted  (o_pk_aborted),
      .o_pk_bin      (o_pk_bin),
      .o_pk_exponent (o_pk_exponent),
      .o_pk_data     (o_pk_data),
      .o_pk_tau      (pk_tau)
  );

  assign o_pk_job         = job;
  assign o_pk_start_time  = start_time;
  assign o_pk_capture_bad = capture_bad;

  always_comb begin
    for (int lane = 0; lane < RADIX; lane++) begin
      o_pk_tau[lane] = POINT_W'(pk_tau[lane]);
    end
  end

  // SATURATION COUNT
  logic [        3:0] saturated_now;
  logic [COUNT_W-1:0] saturated_r;
  logic [  COUNT_W:0] saturated_sum;

  always_comb begin
    saturated_now = '0;
    for (int component = 0; component < 2 * RADIX; component++) begin
      saturated_now = saturated_now + 4'(out_saturated[component]);
    end
  end

  assign saturated_sum = {1'b0, saturated_r} + (COUNT_W + 1)'(saturated_now);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      saturated_r <= '0;
    end else if (i_job_valid && o_job_ready) begin
      saturated_r <= '0;
    end else if (out_valid) begin
      saturated_r <= saturated_sum[COUNT_W] ? '1 : saturated_sum[COUNT_W-1:0];
    end
  end

  assign o_pk_saturated = saturated_r;

  // CYCLE COUNTERS
  logic        bin_timing_r;
  logic [31:0] bin_timer_r;
  logic [31:0] bin_cycles_r;
  logic        search_timing_r;
  logic        search_timing_nxt;
  logic [31:0] search_timer_r;
  logic [31:0] search_cycles_r;

  always_comb begin
    search_timing_nxt = search_timing_r;
    if (i_job_valid && o_job_ready) begin
      search_timing_nxt = i_job.reuse_capture;
    end else if (cap_taken) begin
      search_timing_nxt = 1'b1;
    end
    if (stream_job_end || abort_job) begin
      search_timing_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bin_timing_r    <= 1'b0;
      bin_timer_r     <= '0;
      bin_cycles_r    <= '0;
      search_timing_r <= 1'b0;
      search_timer_r  <= '0;
      search_cycles_r <= '0;
    end else begin
      if (pass_start && cfg_fused) begin
        bin_timing_r <= 1'b1;
        bin_timer_r  <= 32'd1;
      end else if (bin_timing_r) begin
        bin_timer_r <= bin_timer_r + 1'b1;
      end
      if (stream_bin_end || abort_job) begin
        bin_timing_r <= 1'b0;
      end
      if (stream_bin_end || (abort_job && bin_timing_r)) begin
        bin_cycles_r <= bin_timer_r;
      end

      search_timing_r <= search_timing_nxt;
      if (!search_timing_r && search_timing_nxt) begin
        search_timer_r <= 32'd1;
      end else if (search_timing_r) begin
        search_timer_r <= search_timer_r + 1'b1;
      end
      if (stream_job_end) begin
        search_cycles_r <= search_timer_r;
      end
    end
  end

  // OUTPUTS
  assign o_cap_job       = job;
  assign o_rep_job       = job;
  assign o_bin_cycles    = bin_cycles_r;
  assign o_search_cycles = search_cycles_r;

`ifndef SYNTHESIS
  // ASSERTIONS
  property p_no_stream_while_idle;
    @(posedge i_clk) disable iff (!i_rst_n) o_pk_valid |-> $past(
        o_busy
    );
  endproperty
  a_no_stream_while_idle :
  assert property (p_no_stream_while_idle);

  property p_write_targets_work_buffer;
    @(posedge i_clk) disable iff (!i_rst_n) out_write |-> (cfg_dst != cfg_src_a);
  endproperty
  a_write_targets_work_buffer :
  assert property (p_write_targets_work_buffer);

  property p_loads_apart;
    @(posedge i_clk) disable iff (!i_rst_n) i_cap_wr_valid && i_rep_wr_valid |-> (cap_buf != rep_buf);
  endproperty
  a_loads_apart :
  assert property (p_loads_apart);

  property p_load_not_in_pass;
    @(posedge i_clk) disable iff (!i_rst_n) (i_cap_wr_valid || i_rep_wr_valid) |-> !(|(ld_valid & (rd_valid | wr_valid)));
  endproperty
  a_load_not_in_pass :
  assert property (p_load_not_in_pass);
`endif

endmodule

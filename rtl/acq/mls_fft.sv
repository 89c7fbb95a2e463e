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
  localparam int unsigned BITS_W = 5;
  localparam int unsigned PASS_W = 4;
  localparam int unsigned BIN_W = 10;
  localparam int unsigned EXP_W = 8;
  localparam int unsigned HEADROOM_RADIX2 = 1;  // on |I| + |Q|
  localparam int unsigned HEADROOM_RADIX4 = 2;
  localparam int unsigned MAGNITUDE_BITS = 7;  // of a signed 8-bit half word
  localparam bit ODD = (LOG2N % 2) == 1;
  localparam int unsigned PASSES = (LOG2N + 1) / 2;
  localparam int unsigned READ_LATENCY = 2;  // bank register, lane register
  localparam int unsigned TWIDDLE_LATENCY = 3;
  localparam int unsigned TWIDDLE_LEAD = 3;  // twiddles enter the butterfly three cycles after data
  localparam int unsigned BUTTERFLY_LATENCY = 7;
  localparam int unsigned PIPE_LATENCY = READ_LATENCY + BUTTERFLY_LATENCY;
  localparam int unsigned TWIDDLE_DELAY = READ_LATENCY + TWIDDLE_LEAD - TWIDDLE_LATENCY;
  localparam int unsigned DRAIN_CYCLES = PIPE_LATENCY + 4;  // writes land and the maximum settles
  localparam int unsigned DRAIN_W = $clog2(DRAIN_CYCLES + 1);
  localparam logic signed [TW_W-1:0] UNITY = TW_W'(16384);

  // ROLE TABLE SLOTS
  localparam int unsigned ROLE_X = 0;
  localparam int unsigned ROLE_R = 1;
  localparam int unsigned ROLE_W0 = 2;
  localparam int unsigned ROLE_W1 = 3;

  localparam int unsigned ENERGY_W = LOG2N + 16;
  localparam int unsigned ENERGY_BITS_W = $clog2(ENERGY_W + 1);
  localparam int unsigned FUSED_W = ENERGY_BITS_W + 3;
  localparam int unsigned FUSED_TARGET = 8;  // twice the log2 of the output rms aimed at
  localparam int unsigned COUNT_W = 32;

  function automatic logic [ENERGY_BITS_W-1:0] energy_bits(input logic [ENERGY_W-1:0] value);
    logic [ENERGY_BITS_W-1:0] length;
    length = '0;
    for (int b = 0; b < ENERGY_W; b++) begin
      if (value[b]) begin
        length = ENERGY_BITS_W'(b + 1);
      end
    end
    return length;
  endfunction

  function automatic logic [BITS_W-1:0] bit_length(input logic [8:0] value);
    logic [BITS_W-1:0] length;
    length = '0;
    for (int b = 0; b < 9; b++) begin
      if (value[b]) begin
        length = BITS_W'(b + 1);
      end
    end
    return length;
  endfunction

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

  // SEQUENCER STATE
  fft_state_e                               state_r;
  fft_state_e                               state_nxt;
  fft_phase_e                               phase_r;
  fft_phase_e                               phase_nxt;
  acq_job_t                                 job_r;
  acq_job_t                                 job_nxt;
  logic                                     rep_pending_r;
  logic                                     rep_pending_nxt;
  logic                                     cap_pending_r;
  logic                                     cap_pending_nxt;
  logic                                     replica_ready_r;
  logic                                     replica_ready_nxt;
  logic                                     capture_ready_r;
  logic                                     capture_ready_nxt;
  logic        [  PASS_W-1:0]               pass_index_r;
  logic        [  PASS_W-1:0]               pass_index_nxt;
  logic        [   BIN_W-1:0]               bin_index_r;
  logic        [   BIN_W-1:0]               bin_index_nxt;
  logic        [ DRAIN_W-1:0]               drain_r;
  logic        [ DRAIN_W-1:0]               drain_nxt;
  fft_buf_t    [ BUFFERS-1:0]               role_r;  // physical buffer of each role
  fft_buf_t    [ BUFFERS-1:0]               role_nxt;
  fft_buf_t                                 cap_buf_r;
  fft_buf_t                                 cap_buf_nxt;
  fft_buf_t                                 rep_buf_r;
  fft_buf_t                                 rep_buf_nxt;
  logic        [ BUFFERS-1:0][   EXP_W-1:0] exp_r;  // block exponent of each physical buffer
  logic        [ BUFFERS-1:0][   EXP_W-1:0] exp_nxt;
  logic        [ BUFFERS-1:0]               max_clear;
  logic        [ BUFFERS-1:0][         8:0] buf_max;
  logic        [ BUFFERS-1:0][ENERGY_W-1:0] buf_energy;
  logic        [CHANNELS-1:0]               code_busy_r;
  logic        [CHANNELS-1:0]               code_busy_nxt;
  logic        [CHANNELS-1:0]               job_channel_onehot;
  stime_t                                   start_time_r;
  stime_t                                   start_time_nxt;
  logic                                     capture_bad_r;
  logic                                     capture_bad_nxt;
  logic                                     aborted_nxt;  // aborted job end to the stream
  logic                                     cap_start_r;
  logic                                     cap_start_nxt;
  logic                                     rep_start_r;
  logic                                     rep_start_nxt;
  logic                                     abort_job;

  // PASS SETTINGS
  logic                                     cfg_radix2_r;
  logic                                     cfg_radix2_nxt;
  logic                                     cfg_fused_r;
  logic                                     cfg_fused_nxt;
  logic                                     cfg_stream_r;
  logic                                     cfg_stream_nxt;
  logic                                     cfg_first_bin_r;
  logic                                     cfg_first_bin_nxt;
  logic                                     cfg_last_bin_r;
  logic                                     cfg_last_bin_nxt;
  logic        [    LQ_W-1:0]               cfg_quarter_r;
  logic        [    LQ_W-1:0]               cfg_quarter_nxt;
  logic        [ SHIFT_W-1:0]               cfg_shift_r;
  logic        [ SHIFT_W-1:0]               cfg_shift_nxt;
  logic        [   LOG2N-1:0]               cfg_rotation_r;
  logic        [   LOG2N-1:0]               cfg_rotation_nxt;
  fft_buf_t                                 cfg_src_a_r;
  fft_buf_t                                 cfg_src_a_nxt;
  fft_buf_t                                 cfg_src_b_r;
  fft_buf_t                                 cfg_src_b_nxt;
  fft_buf_t                                 cfg_dst_r;
  fft_buf_t                                 cfg_dst_nxt;
  logic signed [         7:0]               cfg_bin_r;
  logic signed [         7:0]               cfg_bin_nxt;
  logic        [   EXP_W-1:0]               cfg_exponent_r;
  logic        [   EXP_W-1:0]               cfg_exponent_nxt;

  // SHIFT RULE
  logic                                     setup_first;
  logic                                     setup_last;
  logic                                     setup_fused;
  logic                                     setup_radix2;
  fft_buf_t                                 setup_src_a;
  fft_buf_t                                 setup_src_b;
  fft_buf_t                                 setup_dst;
  logic        [  BITS_W-1:0]               setup_bits;
  logic        [  BITS_W-1:0]               setup_headroom;
  logic        [  BITS_W-1:0]               setup_shift;
  logic        [   EXP_W-1:0]               setup_exp_in;
  logic signed [   BIN_W-1:0]               setup_bin;
  logic signed [ FUSED_W-1:0]               fused_excess;  // eX + eR + 1 - 2 log2 N - target
  logic                                     pass_done;
  logic                                     pass_busy;
  logic                                     pass_start;
  logic                                     stream_job_end;

  assign fused_excess = FUSED_W'(energy_bits(
      buf_energy[role_r[ROLE_X]]
  )) + FUSED_W'(energy_bits(
      buf_energy[role_r[ROLE_R]]
  )) + FUSED_W'(1) - FUSED_W'(2 * LOG2N + FUSED_TARGET);

  always_comb begin
    setup_first  = (pass_index_r == '0);
    setup_last   = (pass_index_r == PASS_W'(PASSES - 1));
    setup_fused  = (phase_r == PH_BIN) && setup_first;
    setup_radix2 = ODD && setup_first;
    setup_src_b  = role_r[ROLE_R];
    unique case (phase_r)
      PH_REPLICA: begin
        setup_src_a = role_r[ROLE_R];
        setup_dst   = role_r[ROLE_W0];
      end
      PH_CAPTURE: begin
        setup_src_a = role_r[ROLE_X];
        setup_dst   = role_r[ROLE_W1];
      end
      default: begin
        setup_src_a = setup_first ? role_r[ROLE_X] : role_r[ROLE_W0];
        setup_dst   = setup_first ? role_r[ROLE_W0] : role_r[ROLE_W1];
      end
    endcase
    setup_bits     = bit_length(buf_max[setup_src_a]);
    setup_exp_in   = setup_fused ? exp_r[setup_src_a] + exp_r[setup_src_b] : exp_r[setup_src_a];
    setup_headroom = setup_radix2 ? BITS_W'(HEADROOM_RADIX2) : BITS_W'(HEADROOM_RADIX4);
    setup_shift    = '0;
    if (setup_fused) begin
      if (fused_excess > 0) begin
        setup_shift = BITS_W'(fused_excess >>> 1);
      end
    end else if (setup_bits + setup_headroom > BITS_W'(MAGNITUDE_BITS)) begin
      setup_shift = setup_bits + setup_headroom - BITS_W'(MAGNITUDE_BITS);
    end
    setup_bin = BIN_W'(job_r.bin_first) + signed'(bin_index_r);
  end

  assign abort_job = i_abort && (state_r != SEQ_IDLE);

  // JOB CHANNEL
  always_comb begin
    job_channel_onehot = '0;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      job_channel_onehot[channel] = (32'(i_job.channel) == channel);
    end
  end

  // SEQUENCER
  always_comb begin
    state_nxt         = state_r;
    phase_nxt         = phase_r;
    job_nxt           = job_r;
    rep_pending_nxt   = rep_pending_r;
    cap_pending_nxt   = cap_pending_r;
    replica_ready_nxt = replica_ready_r;
    capture_ready_nxt = capture_ready_r;
    pass_index_nxt    = pass_index_r;
    bin_index_nxt     = bin_index_r;
    drain_nxt         = drain_r;
    role_nxt          = role_r;
    cap_buf_nxt       = cap_buf_r;
    rep_buf_nxt       = rep_buf_r;
    exp_nxt           = exp_r;
    max_clear         = '0;
    code_busy_nxt     = code_busy_r;
    start_time_nxt    = start_time_r;
    capture_bad_nxt   = capture_bad_r;
    cap_start_nxt     = 1'b0;
    rep_start_nxt     = 1'b0;
    cfg_radix2_nxt    = cfg_radix2_r;
    cfg_fused_nxt     = cfg_fused_r;
    cfg_stream_nxt    = cfg_stream_r;
    cfg_first_bin_nxt = cfg_first_bin_r;
    cfg_last_bin_nxt  = cfg_last_bin_r;
    cfg_quarter_nxt   = cfg_quarter_r;
    cfg_shift_nxt     = cfg_shift_r;
    cfg_rotation_nxt  = cfg_rotation_r;
    cfg_src_a_nxt     = cfg_src_a_r;
    cfg_src_b_nxt     = cfg_src_b_r;
    cfg_dst_nxt       = cfg_dst_r;
    cfg_bin_nxt       = cfg_bin_r;
    cfg_exponent_nxt  = cfg_exponent_r;

    // Done pulses
    if (rep_pending_r && i_rep_done) begin
      rep_pending_nxt = 1'b0;
    end
    if (cap_pending_r && i_cap_done) begin
      cap_pending_nxt = 1'b0;
      start_time_nxt  = i_cap_start_time;
      capture_bad_nxt = i_cap_bad;
    end

    unique case (state_r)
      SEQ_IDLE: begin
        if (i_job_valid && o_job_ready) begin
          job_nxt                   = i_job;
          code_busy_nxt             = job_channel_onehot;
          rep_pending_nxt           = 1'b1;
          rep_start_nxt             = 1'b1;
          rep_buf_nxt               = role_r[ROLE_R];
          exp_nxt[role_r[ROLE_R]]   = '0;
          max_clear[role_r[ROLE_R]] = 1'b1;
          replica_ready_nxt         = 1'b0;
          capture_ready_nxt         = i_job.reuse_capture;
          if (!i_job.reuse_capture) begin
            cap_pending_nxt           = 1'b1;
            cap_start_nxt             = 1'b1;
            cap_buf_nxt               = role_r[ROLE_X];
            exp_nxt[role_r[ROLE_X]]   = '0;
            max_clear[role_r[ROLE_X]] = 1'b1;
          end
          state_nxt = SEQ_LOAD;
        end
      end

      SEQ_LOAD: begin
        pass_index_nxt = '0;
        bin_index_nxt  = '0;
        if (!replica_ready_r) begin
          if (!rep_pending_r) begin
            phase_nxt = PH_REPLICA;
            state_nxt = SEQ_SETUP;
          end
        end else if (!capture_ready_r) begin
          if (!cap_pending_r) begin
            phase_nxt = PH_CAPTURE;
            state_nxt = SEQ_SETUP;
          end
        end else begin
          phase_nxt = PH_BIN;
          state_nxt = SEQ_SETUP;
        end
      end

      SEQ_SETUP: begin
        // A held result of the previous job keeps the stream from starting.
        if (!((phase_r == PH_BIN) && setup_last && i_pk_busy)) begin
          state_nxt = SEQ_START;
        end
        cfg_radix2_nxt    = setup_radix2;
        cfg_fused_nxt     = setup_fused;
        cfg_stream_nxt    = (phase_r == PH_BIN) && setup_last;
        cfg_first_bin_nxt = (bin_index_r == '0);
        cfg_last_bin_nxt  = (bin_index_r + 1'b1 >= BIN_W'(job_r.bin_count));
        cfg_quarter_nxt   = LQ_W'(LOG2N - 2 + 32'(ODD) - 2 * 32'(pass_index_r));
        cfg_shift_nxt     = SHIFT_W'(setup_shift);
        cfg_rotation_nxt  = setup_fused ? LOG2N'(setup_bin) : '0;
        cfg_src_a_nxt     = setup_src_a;
        cfg_src_b_nxt     = setup_src_b;
        cfg_dst_nxt       = setup_dst;
        cfg_bin_nxt       = setup_bin[7:0];
        cfg_exponent_nxt  = setup_exp_in + EXP_W'(setup_shift);
        if (!((phase_r == PH_BIN) && setup_last)) begin
          exp_nxt[setup_dst]   = setup_exp_in + EXP_W'(setup_shift);
          max_clear[setup_dst] = 1'b1;
        end
      end

      SEQ_START: begin
        state_nxt = SEQ_RUN;
      end

      SEQ_RUN: begin
        if (!pass_busy) begin
          drain_nxt = '0;
          state_nxt = SEQ_DRAIN;
        end
      end

      SEQ_DRAIN: begin
        drain_nxt = drain_r + 1'b1;
        if (pass_done) begin
          pass_index_nxt = pass_index_r + 1'b1;
          state_nxt      = SEQ_SETUP;
          unique case (phase_r)
            PH_REPLICA: begin
              role_nxt[ROLE_R]  = role_r[ROLE_W0];
              role_nxt[ROLE_W0] = role_r[ROLE_R];
              if (setup_last) begin
                replica_ready_nxt = 1'b1;
                state_nxt         = SEQ_LOAD;
              end
            end
            PH_CAPTURE: begin
              role_nxt[ROLE_X]  = role_r[ROLE_W1];
              role_nxt[ROLE_W1] = role_r[ROLE_X];
              if (setup_last) begin
                capture_ready_nxt = 1'b1;
                state_nxt         = SEQ_LOAD;
              end
            end
            default: begin
              if (!setup_first && !setup_last) begin
                role_nxt[ROLE_W0] = role_r[ROLE_W1];
                role_nxt[ROLE_W1] = role_r[ROLE_W0];
              end
              if (setup_last) begin
                pass_index_nxt = '0;
                bin_index_nxt  = bin_index_r + 1'b1;
                if (cfg_last_bin_r) begin
                  state_nxt = SEQ_IDLE;
                end
              end
            end
          endcase
        end
      end

      default: begin
        state_nxt = SEQ_IDLE;
      end
    endcase

    if (stream_job_end || aborted_nxt) begin
      code_busy_nxt = '0;
    end

    if (abort_job) begin
      state_nxt       = SEQ_IDLE;
      rep_pending_nxt = 1'b0;
      cap_pending_nxt = 1'b0;
    end
  end

  // ABORTED JOB END
  logic abort_held_r;
  logic abort_wanted;

  assign abort_wanted = abort_job || abort_held_r;
  assign aborted_nxt  = abort_wanted && !i_pk_busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      abort_held_r <= 1'b0;
    end else begin
      abort_held_r <= abort_wanted && i_pk_busy;
    end
  end

  assign pass_done  = (drain_r == DRAIN_W'(DRAIN_CYCLES));
  assign pass_start = (state_r == SEQ_START);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r         <= SEQ_IDLE;
      phase_r         <= PH_REPLICA;
      rep_pending_r   <= 1'b0;
      cap_pending_r   <= 1'b0;
      replica_ready_r <= 1'b0;
      capture_ready_r <= 1'b0;
      pass_index_r    <= '0;
      bin_index_r     <= '0;
      drain_r         <= '0;
      for (int role = 0; role < BUFFERS; role++) begin
        role_r[role] <= fft_buf_t'(role);
      end
      cap_buf_r       <= fft_buf_t'(ROLE_X);
      rep_buf_r       <= fft_buf_t'(ROLE_R);
      exp_r           <= '0;
      code_busy_r     <= '0;
      cap_start_r     <= 1'b0;
      rep_start_r     <= 1'b0;
      cfg_radix2_r    <= 1'b0;
      cfg_fused_r     <= 1'b0;
      cfg_stream_r    <= 1'b0;
      cfg_first_bin_r <= 1'b0;
      cfg_last_bin_r  <= 1'b0;
      cfg_quarter_r   <= '0;
      cfg_shift_r     <= '0;
      cfg_rotation_r  <= '0;
      cfg_src_a_r     <= '0;
      cfg_src_b_r     <= '0;
      cfg_dst_r       <= '0;
    end else begin
      state_r         <= state_nxt;
      phase_r         <= phase_nxt;
      rep_pending_r   <= rep_pending_nxt;
      cap_pending_r   <= cap_pending_nxt;
      replica_ready_r <= replica_ready_nxt;
      capture_ready_r <= capture_ready_nxt;
      pass_index_r    <= pass_index_nxt;
      bin_index_r     <= bin_index_nxt;
      drain_r         <= drain_nxt;
      role_r          <= role_nxt;
      cap_buf_r       <= cap_buf_nxt;
      rep_buf_r       <= rep_buf_nxt;
      exp_r           <= exp_nxt;
      code_busy_r     <= code_busy_nxt;
      cap_start_r     <= cap_start_nxt;
      rep_start_r     <= rep_start_nxt;
      cfg_radix2_r    <= cfg_radix2_nxt;
      cfg_fused_r     <= cfg_fused_nxt;
      cfg_stream_r    <= cfg_stream_nxt;
      cfg_first_bin_r <= cfg_first_bin_nxt;
      cfg_last_bin_r  <= cfg_last_bin_nxt;
      cfg_quarter_r   <= cfg_quarter_nxt;
      cfg_shift_r     <= cfg_shift_nxt;
      cfg_rotation_r  <= cfg_rotation_nxt;
      cfg_src_a_r     <= cfg_src_a_nxt;
      cfg_src_b_r     <= cfg_src_b_nxt;
      cfg_dst_r       <= cfg_dst_nxt;
    end
  end

  // Job words and stream labels carry no control.
  always_ff @(posedge i_clk) begin
    job_r          <= job_nxt;
    start_time_r   <= start_time_nxt;
    capture_bad_r  <= capture_bad_nxt;
    cfg_bin_r      <= cfg_bin_nxt;
    cfg_exponent_r <= cfg_exponent_nxt;
  end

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
      .i_radix2      (cfg_radix2_r),
      .i_quarter_log2(cfg_quarter_r),
      .i_rotation    (cfg_rotation_r),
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
      rd_valid[b] = gen_valid && ((fft_buf_t'(b) == cfg_src_a_r) || (cfg_fused_r && (fft_buf_t'(b) == cfg_src_b_r)));
      if (!cfg_fused_r) begin
        rd_point[b] = gen_point;
      end else if (fft_buf_t'(b) == cfg_src_a_r) begin
        rd_point[b] = x_position;
      end else begin
        rd_point[b] = r_position;
      end
      wr_valid[b] = out_write && (fft_buf_t'(b) == cfg_dst_r);
      ld_valid[b] = 1'b0;
      ld_point[b] = '0;
      ld_data[b]  = '0;
      if (i_cap_wr_valid && (fft_buf_t'(b) == cap_buf_r)) begin
        ld_valid[b] = 1'b1;
        ld_point[b] = i_cap_wr_addr[LOG2N-1:0];
        ld_data[b]  = i_cap_wr_data;
      end
      if (i_rep_wr_valid && (fft_buf_t'(b) == rep_buf_r)) begin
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
      .i_fused     (cfg_fused_r),
      .i_radix2    (cfg_radix2_r),
      .i_shift     (cfg_shift_r),
      .i_a         (rd_data[cfg_src_a_r]),
      .i_b         (rd_data[cfg_src_b_r]),
      .i_twiddle_re(twiddle_re),
      .i_twiddle_im(twiddle_im),
      .o_y         (out_data),
      .o_saturated (out_saturated)
  );

  // WRITE-BACK AND STREAM
  logic                        stream_bin_end;
  logic [RADIX-1:0][LOG2N-1:0] pk_tau;

  mls_fft_stream #(
      .FFT_POINTS(FFT_POINTS),
      .LATENCY   (PIPE_LATENCY)
  ) u_stream (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_flush       (abort_job),
      .i_aborted     (aborted_nxt),
      .i_stream      (cfg_stream_r),
      .i_first_bin   (cfg_first_bin_r),
      .i_last_bin    (cfg_last_bin_r),
      .i_bin         (cfg_bin_r),
      .i_exponent    (cfg_exponent_r),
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

  assign o_pk_job         = job_r;
  assign o_pk_start_time  = start_time_r;
  assign o_pk_capture_bad = capture_bad_r;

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
    end else if ((state_r == SEQ_IDLE) && i_job_valid && o_job_ready) begin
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
    if ((state_r == SEQ_IDLE) && i_job_valid && o_job_ready) begin
      search_timing_nxt = i_job.reuse_capture;
    end else if (cap_pending_r && i_cap_done) begin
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
      if (pass_start && cfg_fused_r) begin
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
  assign o_job_ready     = (state_r == SEQ_IDLE) && !abort_held_r;
  assign o_cap_start     = cap_start_r;
  assign o_cap_job       = job_r;
  assign o_rep_start     = rep_start_r;
  assign o_rep_job       = job_r;
  assign o_busy          = (state_r != SEQ_IDLE) || abort_held_r;
  assign o_code_busy     = code_busy_r;
  assign o_bin_cycles    = bin_cycles_r;
  assign o_search_cycles = search_cycles_r;

`ifndef SYNTHESIS
  // ASSERTIONS
  property p_roles_distinct;
    @(posedge i_clk) disable iff (!i_rst_n)
      (role_r[0] != role_r[1]) && (role_r[0] != role_r[2]) && (role_r[0] != role_r[3])
      && (role_r[1] != role_r[2]) && (role_r[1] != role_r[3]) && (role_r[2] != role_r[3]);
  endproperty
  a_roles_distinct :
  assert property (p_roles_distinct);

  property p_job_handshake;
    @(posedge i_clk) disable iff (!i_rst_n) i_job_valid && o_job_ready |=> o_busy;
  endproperty
  a_job_handshake :
  assert property (p_job_handshake);

  property p_no_stream_while_idle;
    @(posedge i_clk) disable iff (!i_rst_n) o_pk_valid |-> $past(
        o_busy
    );
  endproperty
  a_no_stream_while_idle :
  assert property (p_no_stream_while_idle);

  property p_write_targets_work_buffer;
    @(posedge i_clk) disable iff (!i_rst_n) out_write |-> (cfg_dst_r != cfg_src_a_r);
  endproperty
  a_write_targets_work_buffer :
  assert property (p_write_targets_work_buffer);

  property p_loads_apart;
    @(posedge i_clk) disable iff (!i_rst_n) i_cap_wr_valid && i_rep_wr_valid |-> (cap_buf_r != rep_buf_r);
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

// Job sequencer of the FFT engine: buffer roles, block exponents and the settings of each pass.
module mls_fft_seq
  import mls_pkg::*;
  import mls_acq_pkg::*;
#(
    parameter  int unsigned FFT_POINTS   = 65536,
    parameter  int unsigned CHANNELS     = MAX_CHANNELS,
    parameter  int unsigned PIPE_LATENCY = 9,
    localparam int unsigned LOG2N        = $clog2(FFT_POINTS),
    localparam int unsigned BUFFERS      = 4,
    localparam int unsigned SHIFT_W      = 4,
    localparam int unsigned LQ_W         = 4,
    localparam int unsigned EXP_W        = 8,
    localparam int unsigned ENERGY_W     = LOG2N + 16
) (
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    // JOBS
    input  logic                                     i_job_valid,
    output logic                                     o_job_ready,
    input  acq_job_t                                 i_job,
    input  logic                                     i_abort,
    output acq_job_t                                 o_job,
    // CAPTURE AND REPLICA
    output logic                                     o_cap_start,
    input  logic                                     i_cap_done,
    input  logic                                     i_cap_bad,
    input  stime_t                                   i_cap_start_time,
    output logic                                     o_cap_taken,
    output fft_buf_t                                 o_cap_buf,
    output stime_t                                   o_start_time,
    output logic                                     o_capture_bad,
    output logic                                     o_rep_start,
    input  logic                                     i_rep_done,
    output fft_buf_t                                 o_rep_buf,
    // BUFFERS
    input  logic        [ BUFFERS-1:0][         8:0] i_buf_max,
    input  logic        [ BUFFERS-1:0][ENERGY_W-1:0] i_buf_energy,
    output logic        [ BUFFERS-1:0]               o_max_clear,
    // PASS
    output logic                                     o_pass_start,
    input  logic                                     i_pass_busy,
    output logic                                     o_radix2,
    output logic                                     o_fused,
    output logic                                     o_stream,
    output logic                                     o_first_bin,
    output logic                                     o_last_bin,
    output logic        [    LQ_W-1:0]               o_quarter,
    output logic        [ SHIFT_W-1:0]               o_shift,
    output logic        [   LOG2N-1:0]               o_rotation,
    output fft_buf_t                                 o_src_a,
    output fft_buf_t                                 o_src_b,
    output fft_buf_t                                 o_dst,
    output logic signed [         7:0]               o_bin,
    output logic        [   EXP_W-1:0]               o_exponent,
    // STREAM
    input  logic                                     i_pk_busy,
    input  logic                                     i_job_end,
    output logic                                     o_flush,
    output logic                                     o_aborted,
    // STATUS
    output logic                                     o_busy,
    output logic        [CHANNELS-1:0]               o_code_busy
);

  localparam int unsigned BITS_W = 5;
  localparam int unsigned PASS_W = 4;
  localparam int unsigned BIN_W = 10;
  localparam int unsigned HEADROOM_RADIX2 = 1;  // on |I| + |Q|
  localparam int unsigned HEADROOM_RADIX4 = 2;
  localparam int unsigned MAGNITUDE_BITS = 7;  // of a signed 8-bit half word
  localparam bit ODD = (LOG2N % 2) == 1;
  localparam int unsigned PASSES = (LOG2N + 1) / 2;
  localparam int unsigned DRAIN_CYCLES = PIPE_LATENCY + 4;  // writes land and the maximum settles
  localparam int unsigned DRAIN_W = $clog2(DRAIN_CYCLES + 1);

  // ROLE TABLE SLOTS
  localparam int unsigned ROLE_X = 0;
  localparam int unsigned ROLE_R = 1;
  localparam int unsigned ROLE_W0 = 2;
  localparam int unsigned ROLE_W1 = 3;

  localparam int unsigned ENERGY_BITS_W = $clog2(ENERGY_W + 1);
  localparam int unsigned FUSED_W = ENERGY_BITS_W + 3;
  localparam int unsigned FUSED_TARGET = 8;  // twice the log2 of the output rms aimed at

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

  // SEQUENCER STATE
  fft_state_e                            state_r;
  fft_state_e                            state_nxt;
  fft_phase_e                            phase_r;
  fft_phase_e                            phase_nxt;
  acq_job_t                              job_r;
  acq_job_t                              job_nxt;
  logic                                  rep_pending_r;
  logic                                  rep_pending_nxt;
  logic                                  cap_pending_r;
  logic                                  cap_pending_nxt;
  logic                                  replica_ready_r;
  logic                                  replica_ready_nxt;
  logic                                  capture_ready_r;
  logic                                  capture_ready_nxt;
  logic        [  PASS_W-1:0]            pass_index_r;
  logic        [  PASS_W-1:0]            pass_index_nxt;
  logic        [   BIN_W-1:0]            bin_index_r;
  logic        [   BIN_W-1:0]            bin_index_nxt;
  logic        [ DRAIN_W-1:0]            drain_r;
  logic        [ DRAIN_W-1:0]            drain_nxt;
  fft_buf_t    [ BUFFERS-1:0]            role_r;  // physical buffer of each role
  fft_buf_t    [ BUFFERS-1:0]            role_nxt;
  fft_buf_t                              cap_buf_r;
  fft_buf_t                              cap_buf_nxt;
  fft_buf_t                              rep_buf_r;
  fft_buf_t                              rep_buf_nxt;
  logic        [ BUFFERS-1:0][EXP_W-1:0] exp_r;  // block exponent of each physical buffer
  logic        [ BUFFERS-1:0][EXP_W-1:0] exp_nxt;
  logic        [ BUFFERS-1:0]            max_clear;
  logic        [CHANNELS-1:0]            code_busy_r;
  logic        [CHANNELS-1:0]            code_busy_nxt;
  logic        [CHANNELS-1:0]            job_channel_onehot;
  stime_t                                start_time_r;
  stime_t                                start_time_nxt;
  logic                                  capture_bad_r;
  logic                                  capture_bad_nxt;
  logic                                  aborted_nxt;  // aborted job end to the stream
  logic                                  cap_start_r;
  logic                                  cap_start_nxt;
  logic                                  rep_start_r;
  logic                                  rep_start_nxt;
  logic                                  abort_job;

  // PASS SETTINGS
  logic                                  cfg_radix2_r;
  logic                                  cfg_radix2_nxt;
  logic                                  cfg_fused_r;
  logic                                  cfg_fused_nxt;
  logic                                  cfg_stream_r;
  logic                                  cfg_stream_nxt;
  logic                                  cfg_first_bin_r;
  logic                                  cfg_first_bin_nxt;
  logic                                  cfg_last_bin_r;
  logic                                  cfg_last_bin_nxt;
  logic        [    LQ_W-1:0]            cfg_quarter_r;
  logic        [    LQ_W-1:0]            cfg_quarter_nxt;
  logic        [ SHIFT_W-1:0]            cfg_shift_r;
  logic        [ SHIFT_W-1:0]            cfg_shift_nxt;
  logic        [   LOG2N-1:0]            cfg_rotation_r;
  logic        [   LOG2N-1:0]            cfg_rotation_nxt;
  fft_buf_t                              cfg_src_a_r;
  fft_buf_t                              cfg_src_a_nxt;
  fft_buf_t                              cfg_src_b_r;
  fft_buf_t                              cfg_src_b_nxt;
  fft_buf_t                              cfg_dst_r;
  fft_buf_t                              cfg_dst_nxt;
  logic signed [         7:0]            cfg_bin_r;
  logic signed [         7:0]            cfg_bin_nxt;
  logic        [   EXP_W-1:0]            cfg_exponent_r;
  logic        [   EXP_W-1:0]            cfg_exponent_nxt;

  // SHIFT RULE
  logic                                  setup_first;
  logic                                  setup_last;
  logic                                  setup_fused;
  logic                                  setup_radix2;
  fft_buf_t                              setup_src_a;
  fft_buf_t                              setup_src_b;
  fft_buf_t                              setup_dst;
  logic        [  BITS_W-1:0]            setup_bits;
  logic        [  BITS_W-1:0]            setup_headroom;
  logic        [  BITS_W-1:0]            setup_shift;
  logic        [   EXP_W-1:0]            setup_exp_in;
  logic signed [   BIN_W-1:0]            setup_bin;
  logic signed [ FUSED_W-1:0]            x_energy_bits;
  logic signed [ FUSED_W-1:0]            r_energy_bits;
  logic signed [ FUSED_W-1:0]            fused_excess;  // eX + eR + 1 - 2 log2 N - target
  logic                                  pass_done;
  logic                                  pass_start;

  assign x_energy_bits = FUSED_W'(energy_bits(i_buf_energy[role_r[ROLE_X]]));
  assign r_energy_bits = FUSED_W'(energy_bits(i_buf_energy[role_r[ROLE_R]]));
  assign fused_excess  = x_energy_bits + r_energy_bits + FUSED_W'(1) -
                         FUSED_W'(2 * LOG2N + FUSED_TARGET);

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
    setup_bits     = bit_length(i_buf_max[setup_src_a]);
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
        if (!i_pass_busy) begin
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

    if (i_job_end || aborted_nxt) begin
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

  // OUTPUTS
  assign o_job_ready   = (state_r == SEQ_IDLE) && !abort_held_r;
  assign o_job         = job_r;
  assign o_cap_start   = cap_start_r;
  assign o_cap_taken   = cap_pending_r && i_cap_done;
  assign o_cap_buf     = cap_buf_r;
  assign o_start_time  = start_time_r;
  assign o_capture_bad = capture_bad_r;
  assign o_rep_start   = rep_start_r;
  assign o_rep_buf     = rep_buf_r;
  assign o_max_clear   = max_clear;
  assign o_pass_start  = pass_start;
  assign o_radix2      = cfg_radix2_r;
  assign o_fused       = cfg_fused_r;
  assign o_stream      = cfg_stream_r;
  assign o_first_bin   = cfg_first_bin_r;
  assign o_last_bin    = cfg_last_bin_r;
  assign o_quarter     = cfg_quarter_r;
  assign o_shift       = cfg_shift_r;
  assign o_rotation    = cfg_rotation_r;
  assign o_src_a       = cfg_src_a_r;
  assign o_src_b       = cfg_src_b_r;
  assign o_dst         = cfg_dst_r;
  assign o_bin         = cfg_bin_r;
  assign o_exponent    = cfg_exponent_r;
  assign o_flush       = abort_job;
  assign o_aborted     = aborted_nxt;
  assign o_busy        = (state_r != SEQ_IDLE) || abort_held_r;
  assign o_code_busy   = code_busy_r;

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

  property p_stream_after_hand_off;
    @(posedge i_clk) disable iff (!i_rst_n) pass_start && cfg_stream_r |-> !i_pk_busy;
  endproperty
  a_stream_after_hand_off :
  assert property (p_stream_after_hand_off);
`endif

endmodule

// Schedule of the per-dump program on the shared datapath, with its result registers.
module mls_loop_program
  import mls_pkg::*;
  import mls_loop_pkg::*;
(
    input logic                       i_clk,
    input logic                       i_rst_n,
    input logic                       i_busy,
    input logic          [STEP_W-1:0] i_step,
    input dump_t                      i_dump,
    input loop_word_t                 i_word,
    input loop_profile_t              i_profile,
    input logic          [       2:0] i_cn0_log2,
    input logic signed   [      15:0] i_cn0_offset,

    // RESULTS
    output logic signed [         31:0] o_pll,
    output logic signed [         31:0] o_fll,
    output logic signed [         31:0] o_dll,
    output logic        [         31:0] o_envelope,
    output logic signed [         15:0] o_pli,
    output logic signed [         31:0] o_freq,
    output logic signed [         31:0] o_accel,
    output logic signed [         31:0] o_code_int,
    output logic signed [         31:0] o_carr_rate,
    output logic signed [         31:0] o_code_rate,
    output logic        [SUM_MAG_W-1:0] o_sum_mag,
    output logic        [         63:0] o_sum_pow,
    output logic        [         15:0] o_cn0,
    output logic                        o_ve_above,
    output logic                        o_vl_above
);

  logic               at_step [S_COMMIT+1];
  logic signed [15:0] pli_r;
  logic        [31:0] mag_r;
  logic signed [31:0] angle_r;

  // Every operation sits at a step fixed in the package schedule, and each result is taken in
  // the exact cycle its unit delivers it, so the datapath carries no tags.
  for (genvar s = 0; s <= S_COMMIT; s++) begin : g_step
    assign at_step[s] = i_busy && (32'(i_step) == s);
  end

  // DATAPATH
  logic                       cordic_valid;
  cordic_op_e                 cordic_op;
  logic signed [CORDIC_W-1:0] cordic_x;
  logic signed [CORDIC_W-1:0] cordic_y;
  logic        [   MAG_W-1:0] cordic_mag;
  logic signed [        31:0] cordic_z;
  logic                       mul_valid;
  logic signed [ MUL_A_W-1:0] mul_a;
  logic signed [ MUL_B_W-1:0] mul_b;
  mul_shift_e                 mul_shift;
  logic signed [        63:0] mul_wide;
  logic signed [        31:0] mul_word;
  logic                       add_valid;
  logic signed [        63:0] add_a;
  logic signed [        63:0] add_b;
  logic                       add_sub;
  add_mode_e                  add_mode;
  logic signed [        63:0] add_out;
  logic                       log_valid;
  logic        [        63:0] log_x;
  logic        [   LOG_W-1:0] log_out;

  mls_loop_datapath u_datapath (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cordic_valid(cordic_valid),
      .i_cordic_op   (cordic_op),
      .i_cordic_x    (cordic_x),
      .i_cordic_y    (cordic_y),
      .o_cordic_mag  (cordic_mag),
      .o_cordic_z    (cordic_z),
      .i_mul_valid   (mul_valid),
      .i_mul_a       (mul_a),
      .i_mul_b       (mul_b),
      .i_mul_shift   (mul_shift),
      .o_mul_wide    (mul_wide),
      .o_mul_word    (mul_word),
      .i_add_valid   (add_valid),
      .i_add_a       (add_a),
      .i_add_b       (add_b),
      .i_add_sub     (add_sub),
      .i_add_mode    (add_mode),
      .o_add         (add_out),
      .i_log_valid   (log_valid),
      .i_log_x       (log_x),
      .o_log         (log_out)
  );

  // RESULT REGISTERS
  logic        [    MAG_W-1:0] env_early_r;
  logic        [    MAG_W-1:0] env_late_r;
  logic        [    MAG_W-1:0] env_prompt_r;
  logic                        ve_above_r;
  logic                        vl_above_r;
  logic signed [         63:0] env_sum_r;
  logic                        dll_zero_r;
  logic                        cos_zero_r;
  logic signed [         31:0] fll_r;
  logic signed [         31:0] dll_r;
  logic signed [         31:0] pll_k0_term_r;
  logic signed [         31:0] pll_k1_term_r;
  logic signed [         31:0] fll_term_r;
  logic signed [         31:0] dll_k0_term_r;
  logic signed [         63:0] pow_r;
  logic signed [         63:0] mu2_r;
  logic        [SUM_MAG_W-1:0] sum_mag_r;
  logic        [         63:0] sum_pow_r;
  logic signed [         63:0] var_r;
  logic        [    LOG_W-1:0] log_mu2_r;
  logic signed [         31:0] accel_r;
  logic signed [         31:0] freq_r;
  logic signed [         31:0] carr_rate_r;
  logic signed [         31:0] code1_r;
  logic signed [         31:0] code2_r;
  logic signed [         31:0] code_int_r;
  logic        [         15:0] cn0_calc_r;

  logic signed [         31:0] fll_raw;
  logic signed [         31:0] fll_fold;
  logic signed [         31:0] dll_now;
  logic signed [         31:0] cos_now;
  logic signed [         63:0] var_raw;
  logic signed [         63:0] cn0_raw;
  logic signed [         31:0] pli_round;
  logic        [          2:0] cn0_shift;
  logic        [SUM_MAG_W-1:0] mean_mag;
  logic signed [         31:0] mean_word;

  always_comb begin
    cn0_shift = i_cn0_log2;
    mean_mag  = sum_mag_r >> cn0_shift;
    mean_word = (mean_mag > SUM_MAG_W'(32'h7FFF_FFFF)) ? 32'sh7FFF_FFFF : $signed(mean_mag[31:0]);
    fll_raw   = add_out[31:0];
    // Before sync, inverting bit 31 moves the difference by half a cycle, so a sign flip between
    // the two prompts does not reach the FLL.
    if (!i_dump.status.sync && ((fll_raw > 32'sh4000_0000) || (fll_raw < -32'sh4000_0000))) begin
      fll_fold = {~fll_raw[31], fll_raw[30:0]};
    end else begin
      fll_fold = fll_raw;
    end
    dll_now   = dll_zero_r ? '0 : cordic_z;
    cos_now   = cos_zero_r ? '0 : cordic_z;
    var_raw   = add_out;
    cn0_raw   = add_out;
    pli_round = ($signed(add_out[31:0]) + 32'sd16384) >>> 15;
  end

  always_ff @(posedge i_clk) begin
    if (at_step[R_E]) begin
      env_early_r <= cordic_mag;
    end
    if (at_step[R_L]) begin
      env_late_r <= cordic_mag;
    end
    if (at_step[R_P]) begin
      angle_r      <= cordic_z;
      env_sum_r    <= add_out;
      env_prompt_r <= cordic_mag;
    end
    if (at_step[R_VE]) begin
      ve_above_r <= (cordic_mag > env_prompt_r);
    end
    if (at_step[R_VL]) begin
      vl_above_r <= (cordic_mag > env_prompt_r);
    end
    if (at_step[S_DIV_DLL]) begin
      dll_zero_r <= (env_sum_r == '0);
    end
    if (at_step[S_ADD_FLL+1]) begin
      fll_r <= i_word.prev_valid ? fll_fold : '0;
    end
    if (at_step[R_GAIN]) begin
      mag_r      <= 32'(mul_word);
      cos_zero_r <= (mul_word == '0);
    end
    if (at_step[S_MUL_K0+MUL_LATENCY]) begin
      pll_k0_term_r <= mul_word;
    end
    if (at_step[S_ADD_MAG+1]) begin
      sum_mag_r <= SUM_MAG_W'(add_out);
    end
    if (at_step[S_MUL_K1+MUL_LATENCY]) begin
      pll_k1_term_r <= mul_word;
    end
    if (at_step[S_MUL_POW+MUL_LATENCY]) begin
      pow_r <= mul_wide;
    end
    if (at_step[S_ADD_ACCEL+1]) begin
      accel_r <= add_out[31:0];
    end
    if (at_step[S_MUL_KF+MUL_LATENCY]) begin
      fll_term_r <= mul_word;
    end
    if (at_step[S_MUL_MU+MUL_LATENCY]) begin
      mu2_r <= mul_wide;
    end
    if (at_step[S_ADD_CARR]) begin
      freq_r <= add_out[31:0];
    end
    if (at_step[S_ADD_CARR+1]) begin
      carr_rate_r <= add_out[31:0];
    end
    if (at_step[S_ADD_POW+1]) begin
      sum_pow_r <= add_out;
    end
    if (at_step[S_ADD_VAR+1]) begin
      var_r <= (var_raw <= 0) ? 64'sd1 : var_raw;
    end
    if (at_step[S_LOG_MU2+LOG_LATENCY]) begin
      log_mu2_r <= log_out;
    end
    if (at_step[S_ADD_CODE1+1]) begin
      code1_r <= add_out[31:0];
    end
    if (at_step[R_DLL]) begin
      dll_r <= dll_now;
    end
    if (at_step[S_ADD_CN0+1]) begin
      if (cn0_raw < 0) begin
        cn0_calc_r <= '0;
      end else if (cn0_raw > 64'sd65535) begin
        cn0_calc_r <= 16'hFFFF;
      end else begin
        cn0_calc_r <= cn0_raw[15:0];
      end
    end
    if (at_step[S_MUL_D0+MUL_LATENCY]) begin
      dll_k0_term_r <= mul_word;
    end
    if (at_step[S_ADD_INT+1]) begin
      code_int_r <= add_out[31:0];
    end
    if (at_step[S_ADD_CODE2+1]) begin
      code2_r <= add_out[31:0];
    end
    if (at_step[S_ADD_PLI+1]) begin
      if (pli_round > 32'sd32767) begin
        pli_r <= 16'sh7FFF;
      end else begin
        pli_r <= pli_round[15:0];
      end
    end
  end

  // CORDIC ISSUE
  always_comb begin
    cordic_valid = 1'b0;
    cordic_op    = CORDIC_ATAN2;
    cordic_x     = '0;
    cordic_y     = '0;
    if (at_step[S_VEC_E]) begin
      cordic_valid = 1'b1;
      cordic_x     = CORDIC_W'($signed(i_dump.acc[ARM_E])) <<< CORDIC_GUARD;
      cordic_y     = CORDIC_W'($signed(i_dump.acc[ARM_E+ARMS])) <<< CORDIC_GUARD;
    end else if (at_step[S_VEC_L]) begin
      cordic_valid = 1'b1;
      cordic_x     = CORDIC_W'($signed(i_dump.acc[ARM_L])) <<< CORDIC_GUARD;
      cordic_y     = CORDIC_W'($signed(i_dump.acc[ARM_L+ARMS])) <<< CORDIC_GUARD;
    end else if (at_step[S_VEC_P]) begin
      cordic_valid = 1'b1;
      cordic_op    = i_dump.status.sync ? CORDIC_ATAN2 : CORDIC_COSTAS;
      cordic_x     = CORDIC_W'($signed(i_dump.acc[ARM_P])) <<< CORDIC_GUARD;
      cordic_y     = CORDIC_W'($signed(i_dump.acc[ARM_P+ARMS])) <<< CORDIC_GUARD;
    end else if (at_step[S_VEC_VE]) begin
      cordic_valid = 1'b1;
      cordic_x     = CORDIC_W'($signed(i_dump.acc[ARM_VE])) <<< CORDIC_GUARD;
      cordic_y     = CORDIC_W'($signed(i_dump.acc[ARM_VE+ARMS])) <<< CORDIC_GUARD;
    end else if (at_step[S_VEC_VL]) begin
      cordic_valid = 1'b1;
      cordic_x     = CORDIC_W'($signed(i_dump.acc[ARM_VL])) <<< CORDIC_GUARD;
      cordic_y     = CORDIC_W'($signed(i_dump.acc[ARM_VL+ARMS])) <<< CORDIC_GUARD;
    end else if (at_step[S_DIV_DLL]) begin
      cordic_valid = 1'b1;
      cordic_op    = CORDIC_DIVIDE;
      cordic_x     = CORDIC_W'(env_sum_r);
      cordic_y     = CORDIC_W'(add_out);
    end else if (at_step[S_DIV_PLI]) begin
      cordic_valid = 1'b1;
      cordic_op    = CORDIC_DIVIDE;
      cordic_x     = CORDIC_W'(mul_word);
      cordic_y     = CORDIC_W'($signed(i_dump.acc[ARM_P]));
    end
  end

  // MULTIPLIER ISSUE
  always_comb begin
    mul_valid = i_busy;
    mul_a     = '0;
    mul_b     = '0;
    mul_shift = SHIFT_32;
    unique case (1'b1)
      at_step[S_MUL_GAIN]: begin
        mul_a     = MUL_A_W'($signed({1'b0, cordic_mag}));
        mul_b     = GAIN_INV;
        mul_shift = SHIFT_31;
      end
      at_step[S_MUL_K0]: begin
        mul_a = MUL_A_W'(angle_r);
        mul_b = i_profile.pll_k0;
      end
      at_step[S_MUL_K1]: begin
        mul_a = MUL_A_W'(angle_r);
        mul_b = i_profile.pll_k1;
      end
      at_step[S_MUL_K2]: begin
        mul_a = MUL_A_W'(angle_r);
        mul_b = i_profile.pll_k2;
      end
      at_step[S_MUL_POW]: begin
        mul_a     = MUL_A_W'(mul_word);
        mul_b     = mul_word;
        mul_shift = SHIFT_8;
      end
      at_step[S_MUL_KF]: begin
        mul_a = MUL_A_W'(fll_r);
        mul_b = i_profile.fll_k;
      end
      at_step[S_MUL_MU]: begin
        mul_a     = MUL_A_W'(mean_word);
        mul_b     = mean_word;
        mul_shift = SHIFT_8;
      end
      at_step[S_MUL_AID]: begin
        mul_a = MUL_A_W'($signed(add_out[31:0]));
        mul_b = i_profile.aid_ratio;
      end
      at_step[S_MUL_DB]: begin
        mul_a     = MUL_A_W'(add_out);
        mul_b     = DB_PER_OCTAVE;
        mul_shift = SHIFT_8;
      end
      at_step[S_MUL_D0]: begin
        mul_a = MUL_A_W'(dll_now);
        mul_b = i_profile.dll_k0;
      end
      at_step[S_MUL_D1]: begin
        mul_a = MUL_A_W'(dll_r);
        mul_b = i_profile.dll_k1;
      end
      at_step[S_MUL_COS]: begin
        mul_a     = MUL_A_W'(cos_now);
        mul_b     = cos_now;
        mul_shift = SHIFT_29;
      end
      default: mul_valid = 1'b0;
    endcase
  end

  // ADDER ISSUE
  always_comb begin
    add_valid = i_busy;
    add_a     = '0;
    add_b     = '0;
    add_sub   = 1'b0;
    add_mode  = ADD_SAT32;
    unique case (1'b1)
      at_step[S_ADD_SUM]: begin
        add_a    = 64'(env_early_r);
        add_b    = 64'(cordic_mag);
        add_mode = ADD_WIDE;
      end
      at_step[S_ADD_DIF]: begin
        add_a    = 64'(env_early_r);
        add_b    = 64'(env_late_r);
        add_sub  = 1'b1;
        add_mode = ADD_WIDE;
      end
      at_step[S_ADD_FLL]: begin
        add_a    = 64'(angle_r);
        add_b    = 64'($signed(i_word.prev_angle));
        add_sub  = 1'b1;
        add_mode = ADD_WRAP32;
      end
      at_step[S_ADD_MAG]: begin
        add_a    = 64'(i_word.sum_mag);
        add_b    = 64'(mul_word);
        add_mode = ADD_WIDE;
      end
      at_step[S_ADD_ACCEL]: begin
        add_a = 64'(i_word.carr_accel);
        add_b = 64'(mul_word);
      end
      at_step[S_ADD_W1]: begin
        add_a = 64'(i_word.carr_freq);
        add_b = i_profile.third_order ? add_out : '0;
      end
      at_step[S_ADD_W2]: begin
        add_a = add_out;
        add_b = 64'(pll_k1_term_r);
      end
      at_step[S_ADD_W3]: begin
        add_a = add_out;
        add_b = 64'(fll_term_r);
      end
      at_step[S_ADD_CARR]: begin
        add_a = add_out;
        add_b = 64'(pll_k0_term_r);
      end
      at_step[S_ADD_DELTA]: begin
        add_a   = add_out;
        add_b   = 64'(i_word.carr_base);
        add_sub = 1'b1;
      end
      at_step[S_ADD_POW]: begin
        add_a    = $signed(i_word.sum_pow);
        add_b    = pow_r;
        add_mode = ADD_WIDE;
      end
      at_step[S_ADD_VAR]: begin
        add_a    = $signed(add_out >> cn0_shift);
        add_b    = mu2_r;
        add_sub  = 1'b1;
        add_mode = ADD_WIDE;
      end
      at_step[S_ADD_CODE1]: begin
        add_a = 64'(i_word.code_base);
        add_b = 64'(mul_word);
      end
      at_step[S_ADD_DL]: begin
        add_a    = 64'(log_mu2_r);
        add_b    = 64'(log_out);
        add_sub  = 1'b1;
        add_mode = ADD_WIDE;
      end
      at_step[S_ADD_CN0]: begin
        add_a = 64'(mul_word);
        add_b = 64'(i_cn0_offset);
      end
      at_step[S_ADD_INT]: begin
        add_a = 64'(i_word.code_int);
        add_b = 64'(mul_word);
      end
      at_step[S_ADD_CODE2]: begin
        add_a = 64'(code1_r);
        add_b = add_out;
      end
      at_step[S_ADD_PLI]: begin
        add_a   = 64'(mul_word);
        add_b   = 64'(QUOT_ONE);
        add_sub = 1'b1;
      end
      at_step[S_ADD_CODE]: begin
        add_a = 64'(code2_r);
        add_b = 64'(dll_k0_term_r);
      end
      default: add_valid = 1'b0;
    endcase
  end

  // LOG2 ISSUE
  always_comb begin
    log_valid = at_step[S_LOG_MU2] || at_step[S_LOG_VAR];
    log_x     = at_step[S_LOG_MU2] ? 64'(mu2_r) : 64'(var_r);
  end

  // RESULTS
  assign o_pll       = angle_r;
  assign o_fll       = fll_r;
  assign o_dll       = dll_r;
  assign o_envelope  = mag_r;
  assign o_pli       = pli_r;
  assign o_freq      = freq_r;
  assign o_accel     = accel_r;
  assign o_code_int  = code_int_r;
  assign o_carr_rate = carr_rate_r;
  assign o_code_rate = add_out[31:0];
  assign o_sum_mag   = sum_mag_r;
  assign o_sum_pow   = sum_pow_r;
  assign o_cn0       = cn0_calc_r;
  assign o_ve_above  = ve_above_r;
  assign o_vl_above  = vl_above_r;

  // The program reads the five pilot arms and the filter part of the channel word.
  logic unused;
  assign unused = ^{i_dump.channel, i_dump.sample, i_dump.acc[5], i_dump.acc[11], i_dump.fe_fault, i_dump.reload,
                    i_dump.parity, i_word.bump_early, i_word.bump_late,
                    i_dump.saturated, i_dump.phase, i_dump.status.state, i_dump.status.slip,
                    i_dump.status.sec_invert, i_word.load_pending,
                    i_word.load_sample, i_word.prev_sample, i_word.lock_count, i_word.state_dumps,
                    i_word.cn0_count, i_word.cn0};

`ifndef SYNTHESIS
  property p_step_in_program;
    @(posedge i_clk) disable iff (!i_rst_n) i_busy |-> (32'(i_step) <= S_COMMIT);
  endproperty
  a_step_in_program :
  assert property (p_step_in_program);
`endif

endmodule

// Replica levels of the six arms and the carrier wipe of one sample.
module mls_lane_arms
  import mls_pkg::*;
  import mls_lane_pkg::*;
(
    input  logic         [PILOT_ARMS-1:0][31:0] i_arm_frac,
    input  logic         [PILOT_ARMS-1:0][ 5:0] i_arm_mod33,
    input  logic         [      ARMS-1:0]       i_code_nonzero,
    input  logic         [      ARMS-1:0]       i_code_bit,
    input  logic         [      ARMS-1:0]       i_code_ok,
    input  logic                                i_sec_bit,
    input  logic                                i_sec_ok,
    input  chan_status_t                        i_status,
    input  chan_cfg_t                           i_cfg,
    input  logic         [          32:0]       i_tmboc_mask,
    input  logic         [           4:0]       i_carr_index,
    input  band_sample_t                        i_sample,
    output replica_t     [      ARMS-1:0]       o_replica,
    output logic signed  [    WIPE_W-1:0]       o_wipe_i,
    output logic signed  [    WIPE_W-1:0]       o_wipe_q,
    output logic                                o_parity
);

  // SUBCARRIERS
  logic                        is_e1;
  logic [PILOT_ARMS-1:0]       pilot_neg;
  logic [PILOT_ARMS-1:0]       data_neg;
  logic [PILOT_ARMS-1:0]       pilot_double;
  logic [PILOT_ARMS-1:0]       data_double;
  logic [PILOT_ARMS-1:0]       lfsr_chip;
  logic [PILOT_ARMS-1:0][31:0] lfsr_next;

  assign is_e1 = i_cfg.signal_type == SIG_E1;

  for (genvar a = 0; a < PILOT_ARMS; a++) begin : g_arm
    mls_code_gen u_code_gen (
        .i_frac        (i_arm_frac[a]),
        .i_chip_mod33  (i_arm_mod33[a]),
        .i_tmboc_mask  (i_tmboc_mask),
        .i_e1          (is_e1),
        .i_pilot_bit   (i_code_bit[a]),
        .i_data_bit    (i_code_bit[ARM_DATA]),
        .o_pilot_neg   (pilot_neg[a]),
        .o_data_neg    (data_neg[a]),
        .o_pilot_double(pilot_double[a]),
        .o_data_double (data_double[a]),
        .i_lfsr_state  (32'd0),
        .i_lfsr_taps   (32'd0),
        .o_lfsr_next   (lfsr_next[a]),
        .o_lfsr_chip   (lfsr_chip[a])
    );
  end

  // SECONDARY WIPE AND POLARITY
  logic word_signal;
  logic wipe_sec;
  logic sec_neg;
  logic data_invert;

  assign word_signal = word_code(i_cfg.signal_type);
  assign wipe_sec    = word_signal && i_status.sync;
  assign sec_neg     = wipe_sec && (i_sec_bit ^ i_status.sec_invert);
  assign data_invert = is_e1 && i_status.sync && i_status.sec_invert;

  // REPLICA VALUES
  logic [ARMS-1:0] used_bad;

  always_comb begin
    for (int a = 0; a < int'(PILOT_ARMS); a++) begin
      if (word_signal) begin
        o_replica[a].nonzero  = i_code_ok[a] && (i_sec_ok || !wipe_sec);
        o_replica[a].negative = pilot_neg[a] ^ sec_neg;
        o_replica[a].doubled  = pilot_double[a];
      end else begin
        o_replica[a].nonzero  = i_code_nonzero[a];
        o_replica[a].negative = i_code_bit[a];
        o_replica[a].doubled  = 1'b0;
      end
      used_bad[a] = i_code_nonzero[a] && !o_replica[a].nonzero;
    end
    if (word_signal) begin
      o_replica[ARM_DATA].nonzero  = i_code_ok[ARM_DATA];
      o_replica[ARM_DATA].negative = data_neg[ARM_PROMPT] ^ data_invert;
      o_replica[ARM_DATA].doubled  = data_double[ARM_PROMPT];
    end else begin
      o_replica[ARM_DATA].nonzero  = i_code_nonzero[ARM_DATA];
      o_replica[ARM_DATA].negative = i_code_bit[ARM_DATA];
      o_replica[ARM_DATA].doubled  = 1'b0;
    end
    used_bad[ARM_DATA] = i_code_nonzero[ARM_DATA] && !o_replica[ARM_DATA].nonzero;
  end

  assign o_parity = used_bad != '0;

  // CARRIER WIPE
  logic signed [       4:0] cosine;
  logic signed [       4:0] sine;
  logic signed [WIPE_W-1:0] product_ic;
  logic signed [WIPE_W-1:0] product_qs;
  logic signed [WIPE_W-1:0] product_qc;
  logic signed [WIPE_W-1:0] product_is;

  assign cosine     = carrier_cos(i_carr_index);
  assign sine       = carrier_sin(i_carr_index);
  assign product_ic = WIPE_W'(i_sample.i) * WIPE_W'(cosine);
  assign product_qs = WIPE_W'(i_sample.q) * WIPE_W'(sine);
  assign product_qc = WIPE_W'(i_sample.q) * WIPE_W'(cosine);
  assign product_is = WIPE_W'(i_sample.i) * WIPE_W'(sine);
  assign o_wipe_i   = product_ic + product_qs;
  assign o_wipe_q   = product_qc - product_is;

  logic unused_bits;
  assign unused_bits = ^{data_neg, data_double, lfsr_chip, lfsr_next, i_sample.bad, i_status.state,
                         i_status.slip, i_cfg};

endmodule

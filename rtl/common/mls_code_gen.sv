// Replica chip arithmetic shared by the lanes, the verification unit and the replica builder.
module mls_code_gen (
    input  logic [31:0] i_frac,
    input  logic [ 5:0] i_chip_mod33,
    input  logic [32:0] i_tmboc_mask,
    input  logic        i_e1,
    input  logic        i_pilot_bit,
    input  logic        i_data_bit,
    output logic        o_pilot_neg,
    output logic        o_data_neg,
    output logic        o_pilot_double,
    output logic        o_data_double,
    input  logic [31:0] i_lfsr_state,
    input  logic [31:0] i_lfsr_taps,
    output logic [31:0] o_lfsr_next,
    output logic        o_lfsr_chip
);

  // SUBCARRIERS
  logic        boc11_neg;
  logic [19:0] boc61_scaled;
  logic        boc61_neg;
  logic        use_boc61;
  logic        boc_differ;

  assign boc11_neg    = i_frac[31];
  assign boc61_scaled = {i_frac[31:16], 3'b000} + {1'b0, i_frac[31:16], 2'b00};
  assign boc61_neg    = boc61_scaled[16];
  assign use_boc61    = !i_e1 && (i_chip_mod33 < 6'd33) && i_tmboc_mask[i_chip_mod33];
  assign boc_differ   = boc11_neg ^ boc61_neg;

  // REPLICA SIGNS
  // An E1 level takes the sign of its BOC(1,1) term, which always outweighs the BOC(6,1) term, and
  // the E1C pilot is negated as the signal definition states. The E1 input only steers the
  // subcarrier select and the BOC(1,1) sign, to keep it off the late BOC(6,1) bit.
  assign o_pilot_neg = i_pilot_bit ^ (use_boc61 ? boc61_neg : (boc11_neg ^ i_e1));
  assign o_data_neg = i_data_bit ^ boc11_neg;

  // E1 LEVEL MAGNITUDES
  assign o_pilot_double = i_e1 && boc_differ;
  assign o_data_double = i_e1 && !boc_differ;

  logic unused_bits;
  assign unused_bits = ^{i_frac[15:0], boc61_scaled[19:17], boc61_scaled[15:0]};

  // PROGRAMMABLE LFSR
  assign o_lfsr_chip = i_lfsr_state[0];
  assign o_lfsr_next = (i_lfsr_state >> 1) ^ (i_lfsr_state[0] ? i_lfsr_taps : 32'd0);

endmodule

// Propagates a candidate's code and carrier phase from the capture start to a later sample.
module mls_verify_prop
  import mls_pkg::*;
  import mls_verify_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_start,
    input  logic                       i_align,        // also find the next code period start
    input  logic        [        31:0] i_elapsed,      // samples from the capture start
    input  logic        [        31:0] i_code_rate,
    input  logic        [        31:0] i_carr_rate,
    input  logic        [        47:0] i_code_start,   // 2^-32 chip
    input  logic signed [OFFSET_W-1:0] i_offset,       // sixteenths of a chip
    input  logic        [  CHIP_W-1:0] i_code_len,
    output logic                       o_busy,
    output logic                       o_done,
    output logic        [ EPOCH_W-1:0] o_epoch,
    output code_phase_t                o_code,
    output logic        [        31:0] o_carr_cycles,
    output logic        [        31:0] o_carr_frac,
    output logic        [ ALIGN_W-1:0] o_align         // samples to the next code period start
);

  localparam int unsigned PART_STEPS = 8;
  localparam int unsigned CHIPS_W = 33;
  localparam int unsigned TOTAL_W = 66;
  localparam logic [5:0] MOD33 = 6'd33;

  prop_state_e                state_r;
  prop_state_e                state_nxt;

  // OPERANDS
  logic        [        31:0] elapsed_r;
  logic        [        31:0] code_rate_r;
  logic        [        31:0] carr_rate_r;
  logic        [        47:0] code_start_r;
  logic signed [OFFSET_W-1:0] offset_r;
  logic        [  CHIP_W-1:0] code_len_r;
  logic                       align_r;

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      align_r      <= i_align;
      elapsed_r    <= i_elapsed;
      code_rate_r  <= i_code_rate;
      carr_rate_r  <= i_carr_rate;
      code_start_r <= i_code_start;
      offset_r     <= i_offset;
      code_len_r   <= i_code_len;
    end
  end

  // PARTIAL PRODUCTS
  logic [ 3:0] step_r;
  logic [31:0] part_a;
  logic [15:0] part_b;
  logic [31:0] part_r;
  logic [ 5:0] part_shift_r;
  logic        part_carr_r;
  logic        part_valid_r;
  logic [63:0] code_prod_r;
  logic [63:0] carr_prod_r;

  assign part_a = step_r[2] ? carr_rate_r : code_rate_r;
  assign part_b = step_r[0] ? elapsed_r[31:16] : elapsed_r[15:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r       <= '0;
      part_valid_r <= 1'b0;
    end else begin
      part_valid_r <= 1'b0;
      if (i_start) begin
        step_r <= '0;
      end else if ((state_r == PROP_MULTIPLY) && (step_r < 4'(PART_STEPS))) begin
        step_r       <= step_r + 1'b1;
        part_valid_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    part_r       <= 32'(part_a[step_r[1]*16+:16]) * 32'(part_b);
    part_shift_r <= 6'((32'(step_r[1]) + 32'(step_r[0])) * 16);
    part_carr_r  <= step_r[2];
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      code_prod_r <= '0;
      carr_prod_r <= '0;
    end else if (part_valid_r) begin
      if (part_carr_r) begin
        carr_prod_r <= carr_prod_r + (64'(part_r) << part_shift_r);
      end else begin
        code_prod_r <= code_prod_r + (64'(part_r) << part_shift_r);
      end
    end else if (state_r == PROP_SUM) begin
      // The carrier rate is signed, so the unsigned product is corrected once.
      if (carr_rate_r[31]) begin
        carr_prod_r <= carr_prod_r - {elapsed_r, 32'd0};
      end
    end
  end

  // CODE PHASE SUM
  logic signed [TOTAL_W-1:0] total;

  assign total = $signed(
      {18'd0, code_start_r}
  ) + (TOTAL_W'(offset_r) <<< 28) + $signed(
      {2'b00, code_prod_r}
  );

  // EPOCH AND CHIP DIVISION
  logic [        5:0] count_r;
  logic [CHIPS_W-1:0] quotient_r;
  logic [ CHIP_W-1:0] remainder_r;
  logic [   CHIP_W:0] remainder_shift;
  logic               remainder_ge;
  logic [       31:0] frac_r;
  logic [ CHIP_W-1:0] chip_r;

  assign remainder_shift = {remainder_r, quotient_r[CHIPS_W-1]};
  assign remainder_ge    = remainder_shift >= {1'b0, code_len_r};

  // CHIP MODULO 33
  logic [CHIP_W-1:0] mod_quotient_r;
  logic [       5:0] mod_remainder_r;
  logic [       6:0] mod_shift;
  logic              mod_ge;

  assign mod_shift = {mod_remainder_r, mod_quotient_r[CHIP_W-1]};
  assign mod_ge    = mod_shift >= {1'b0, MOD33};

  always_ff @(posedge i_clk) begin
    case (state_r)
      PROP_SUM: begin
        quotient_r  <= total[TOTAL_W-2:32];
        frac_r      <= total[31:0];
        remainder_r <= '0;
        count_r     <= 6'(CHIPS_W);
      end
      PROP_EPOCH: begin
        quotient_r <= {quotient_r[CHIPS_W-2:0], remainder_ge};
        remainder_r <= remainder_ge ? CHIP_W'(remainder_shift - {1'b0, code_len_r}) :
                                      remainder_shift[CHIP_W-1:0];
        count_r <= count_r - 1'b1;
        if (count_r == 6'd1) begin
          mod_quotient_r  <= remainder_ge ? CHIP_W'(remainder_shift - {1'b0, code_len_r}) :
                                            remainder_shift[CHIP_W-1:0];
          mod_remainder_r <= '0;
          count_r <= 6'(CHIP_W);
        end
      end
      PROP_MOD33: begin
        mod_quotient_r  <= {mod_quotient_r[CHIP_W-2:0], mod_ge};
        mod_remainder_r <= mod_ge ? 6'(mod_shift - {1'b0, MOD33}) : mod_shift[5:0];
        count_r         <= count_r - 1'b1;
      end
      PROP_ALIGN_SET: begin
        count_r <= 6'(ALIGN_W);
      end
      PROP_ALIGN: begin
        count_r <= count_r - 1'b1;
      end
      default: begin
      end
    endcase
  end

  // CODE PERIOD ALIGNMENT
  // Restoring division of the distance to the next period by the code rate,
  // one quotient bit per cycle, with the quotient shifted into the dividend.
  logic [ALIGN_W-1:0] align_dividend_r;
  logic [       31:0] align_remainder_r;
  logic [       32:0] align_shift;
  logic               align_ge;
  logic [       47:0] align_phase;
  logic [       47:0] align_period;
  logic               align_none;

  assign align_phase  = 48'({chip_r, frac_r});
  assign align_period = 48'({code_len_r, 32'd0});
  assign align_none   = align_phase < 48'(code_rate_r);
  assign align_shift  = {align_remainder_r, align_dividend_r[ALIGN_W-1]};
  assign align_ge     = align_shift >= {1'b0, code_rate_r};

  always_ff @(posedge i_clk) begin
    case (state_r)
      PROP_ALIGN_SET: begin
        align_dividend_r  <= align_none ? '0 :
                             ALIGN_W'(align_period - align_phase + 48'(code_rate_r) - 48'd1);
        align_remainder_r <= '0;
      end
      PROP_ALIGN: begin
        align_dividend_r  <= {align_dividend_r[ALIGN_W-2:0], align_ge};
        align_remainder_r <= align_ge ? 32'(align_shift - {1'b0, code_rate_r}) : align_shift[31:0];
      end
      default: begin
      end
    endcase
  end

  // SEQUENCE
  always_comb begin
    state_nxt = state_r;
    case (state_r)
      PROP_IDLE: begin
        if (i_start) begin
          state_nxt = PROP_MULTIPLY;
        end
      end
      PROP_MULTIPLY: begin
        if ((step_r == 4'(PART_STEPS)) && !part_valid_r) begin
          state_nxt = PROP_SUM;
        end
      end
      PROP_SUM: begin
        state_nxt = PROP_EPOCH;
      end
      PROP_EPOCH: begin
        if (count_r == 6'd1) begin
          state_nxt = align_r ? PROP_ALIGN_SET : PROP_MOD33;
        end
      end
      PROP_MOD33: begin
        if (count_r == 6'd1) begin
          state_nxt = PROP_DONE;
        end
      end
      PROP_ALIGN_SET: begin
        state_nxt = PROP_ALIGN;
      end
      PROP_ALIGN: begin
        if (count_r == 6'd1) begin
          state_nxt = PROP_DONE;
        end
      end
      default: begin
        state_nxt = PROP_IDLE;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= PROP_IDLE;
    end else begin
      state_r <= state_nxt;
    end
  end

  // RESULTS
  always_ff @(posedge i_clk) begin
    if ((state_r == PROP_EPOCH) && (count_r == 6'd1)) begin
      chip_r <= remainder_ge ? CHIP_W'(remainder_shift - {1'b0, code_len_r}) :
                               remainder_shift[CHIP_W-1:0];
    end
  end

  assign o_busy            = (state_r != PROP_IDLE);
  assign o_done            = (state_r == PROP_DONE);
  assign o_epoch           = quotient_r[EPOCH_W-1:0];
  assign o_code.chip       = chip_r;
  assign o_code.frac       = frac_r;
  assign o_code.chip_mod33 = mod_remainder_r;
  assign o_carr_cycles     = carr_prod_r[63:32];
  assign o_carr_frac       = carr_prod_r[31:0];
  assign o_align           = align_dividend_r;

  logic unused_bits;
  assign unused_bits = ^{total[TOTAL_W-1], quotient_r[CHIPS_W-1:EPOCH_W], mod_quotient_r};

`ifndef SYNTHESIS
  property p_start_when_idle;
    @(posedge i_clk) disable iff (!i_rst_n) i_start |-> (state_r == PROP_IDLE);
  endproperty
  a_start_when_idle :
  assert property (p_start_when_idle);

  property p_phase_positive;
    @(posedge i_clk) disable iff (!i_rst_n) (state_r == PROP_SUM) |-> !total[TOTAL_W-1];
  endproperty
  a_phase_positive :
  assert property (p_phase_positive);

  property p_code_len_nonzero;
    @(posedge i_clk) disable iff (!i_rst_n) (state_r == PROP_EPOCH) |-> (code_len_r != '0);
  endproperty
  a_code_len_nonzero :
  assert property (p_code_len_nonzero);
`endif

endmodule

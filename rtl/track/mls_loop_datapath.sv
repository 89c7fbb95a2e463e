// Shared arithmetic of the loop engine: CORDIC, multiplier, adder and log2.
module mls_loop_datapath
  import mls_loop_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // CORDIC
    input  logic                       i_cordic_valid,
    input  cordic_op_e                 i_cordic_op,
    input  logic signed [CORDIC_W-1:0] i_cordic_x,
    input  logic signed [CORDIC_W-1:0] i_cordic_y,
    output logic        [   MAG_W-1:0] o_cordic_mag,
    output logic signed [        31:0] o_cordic_z,

    // MULTIPLIER
    input  logic                      i_mul_valid,
    input  logic signed [MUL_A_W-1:0] i_mul_a,
    input  logic signed [MUL_B_W-1:0] i_mul_b,
    input  mul_shift_e                i_mul_shift,
    output logic signed [       63:0] o_mul_wide,
    output logic signed [       31:0] o_mul_word,

    // ADDER
    input  logic               i_add_valid,
    input  logic signed [63:0] i_add_a,
    input  logic signed [63:0] i_add_b,
    input  logic               i_add_sub,
    input  add_mode_e          i_add_mode,
    output logic signed [63:0] o_add,

    // LOG2
    input  logic             i_log_valid,
    input  logic [     63:0] i_log_x,
    output logic [LOG_W-1:0] o_log
);

  localparam int unsigned PROD_W = MUL_A_W + MUL_B_W;

  // CORDIC
  logic                       cordic_valid;
  logic signed [CORDIC_W-1:0] cordic_x;

  mls_cordic #(
      .WIDTH(CORDIC_W),
      .ITER (CORDIC_ITER)
  ) u_cordic (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_cordic_valid),
      .i_op   (i_cordic_op),
      .i_x    (i_cordic_x),
      .i_y    (i_cordic_y),
      .o_valid(cordic_valid),
      .o_x    (cordic_x),
      .o_z    (o_cordic_z)
  );

  // Drop the guard bits of the vectoring input scaling.
  assign o_cordic_mag = MAG_W'(cordic_x >>> CORDIC_GUARD);

  // MULTIPLIER
  // The 35 x 32 product is split at bit 16 of b into two partial products, summed one stage later.
  logic                       mul_valid_r [3];
  logic signed [ MUL_A_W-1:0] mul_a_r;
  logic signed [ MUL_B_W-1:0] mul_b_r;
  mul_shift_e                 mul_shift_r [3];
  logic signed [MUL_A_W+16:0] part_low_r;
  logic signed [MUL_A_W+15:0] part_high_r;
  logic signed [  PROD_W-1:0] prod_r;
  logic signed [    PROD_W:0] prod_round;
  logic signed [    PROD_W:0] prod_shift;
  logic signed [        63:0] mul_wide_r;
  logic signed [        31:0] mul_word_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mul_valid_r[0] <= 1'b0;
      mul_valid_r[1] <= 1'b0;
      mul_valid_r[2] <= 1'b0;
    end else begin
      mul_valid_r[0] <= i_mul_valid;
      mul_valid_r[1] <= mul_valid_r[0];
      mul_valid_r[2] <= mul_valid_r[1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_mul_valid) begin
      mul_a_r        <= i_mul_a;
      mul_b_r        <= i_mul_b;
      mul_shift_r[0] <= i_mul_shift;
    end
    if (mul_valid_r[0]) begin
      part_low_r     <= mul_a_r * $signed({1'b0, mul_b_r[15:0]});
      part_high_r    <= mul_a_r * $signed(mul_b_r[31:16]);
      mul_shift_r[1] <= mul_shift_r[0];
    end
    if (mul_valid_r[1]) begin
      prod_r         <= (PROD_W'(part_high_r) <<< 16) + PROD_W'(part_low_r);
      mul_shift_r[2] <= mul_shift_r[1];
    end
  end

  // Round half up, then saturate to both result widths.
  always_comb begin
    prod_round = {prod_r[PROD_W-1], prod_r};
    unique case (mul_shift_r[2])
      SHIFT_8: begin
        prod_round = prod_round + (PROD_W + 1)'(1 << 7);
        prod_shift = prod_round >>> 8;
      end
      SHIFT_29: begin
        prod_round = prod_round + (PROD_W + 1)'(1 << 28);
        prod_shift = prod_round >>> 29;
      end
      SHIFT_31: begin
        prod_round = prod_round + (PROD_W + 1)'(1 << 30);
        prod_shift = prod_round >>> 31;
      end
      default: begin
        prod_round = prod_round + (PROD_W + 1)'(64'd1 << 31);
        prod_shift = prod_round >>> 32;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (mul_valid_r[2]) begin
      mul_wide_r <= saturate_64(prod_shift);
      mul_word_r <= saturate_32(prod_shift);
    end
  end

  assign o_mul_wide = mul_wide_r;
  assign o_mul_word = mul_word_r;

  function automatic logic signed [63:0] saturate_64(logic signed [PROD_W:0] value);
    if (value > (PROD_W + 1)'(64'sh7FFF_FFFF_FFFF_FFFF)) begin
      return 64'sh7FFF_FFFF_FFFF_FFFF;
    end else if (value < -(PROD_W + 1)'(64'sh7FFF_FFFF_FFFF_FFFF) - 1) begin
      return 64'sh8000_0000_0000_0000;
    end
    return value[63:0];
  endfunction

  function automatic logic signed [31:0] saturate_32(logic signed [PROD_W:0] value);
    if (value > (PROD_W + 1)'(32'sh7FFF_FFFF)) begin
      return 32'sh7FFF_FFFF;
    end else if (value < -(PROD_W + 1)'(32'sh7FFF_FFFF) - 1) begin
      return 32'sh8000_0000;
    end
    return value[31:0];
  endfunction

  // ADDER
  logic signed [64:0] add_sum;
  logic signed [63:0] add_r;

  always_comb begin
    if (i_add_sub) begin
      add_sum = {i_add_a[63], i_add_a} - {i_add_b[63], i_add_b};
    end else begin
      add_sum = {i_add_a[63], i_add_a} + {i_add_b[63], i_add_b};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_add_valid) begin
      unique case (i_add_mode)
        ADD_SAT32: begin
          if (add_sum > 65'sh7FFF_FFFF) begin
            add_r <= 64'sh7FFF_FFFF;
          end else if (add_sum < -65'sh8000_0000) begin
            add_r <= -64'sh8000_0000;
          end else begin
            add_r <= add_sum[63:0];
          end
        end
        ADD_WRAP32: begin
          add_r <= 64'(signed'(add_sum[31:0]));
        end
        default: begin
          add_r <= add_sum[63:0];
        end
      endcase
    end
  end

  assign o_add = add_r;

  // LOG2
  logic [     63:0] log_x_r;
  logic [      5:0] log_exp;
  logic [      7:0] log_frac;
  logic [LOG_W-1:0] log_r;

  always_ff @(posedge i_clk) begin
    if (i_log_valid) begin
      log_x_r <= i_log_x;
    end
  end

  always_comb begin
    log_exp = '0;
    for (int bit_index = 0; bit_index < 64; bit_index++) begin
      if (log_x_r[bit_index]) begin
        log_exp = 6'(bit_index);
      end
    end
    log_frac = 8'((log_x_r << (6'd63 - log_exp)) >> 55);
  end

  always_ff @(posedge i_clk) begin
    log_r <= {log_exp, log_frac};
  end

  assign o_log = log_r;

`ifndef SYNTHESIS
  property p_cordic_drained;
    @(posedge i_clk) disable iff (!i_rst_n) cordic_valid |-> !$isunknown(
        cordic_x
    );
  endproperty
  a_cordic_drained :
  assert property (p_cordic_drained);

  property p_mul_known;
    @(posedge i_clk) disable iff (!i_rst_n) i_mul_valid |-> !$isunknown(
        {i_mul_a, i_mul_b}
    );
  endproperty
  a_mul_known :
  assert property (p_mul_known);
`endif

endmodule

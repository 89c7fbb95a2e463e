// Fused conjugate product, four-point butterfly, twiddle multiply and block scaling.
module mls_fft_butterfly #(
    localparam int unsigned RADIX   = 4,
    localparam int unsigned WORD_W  = 16,
    localparam int unsigned TW_W    = 16,
    localparam int unsigned SHIFT_W = 4
) (
    input  logic                           i_clk,
    input  logic                           i_fused,
    input  logic                           i_radix2,
    input  logic [SHIFT_W-1:0]             i_shift,
    input  logic [  RADIX-1:0][WORD_W-1:0] i_a,           // X on a fused pass
    input  logic [  RADIX-1:0][WORD_W-1:0] i_b,           // R on a fused pass
    input  logic [  RADIX-1:0][  TW_W-1:0] i_twiddle_re,  // three cycles after i_a
    input  logic [  RADIX-1:0][  TW_W-1:0] i_twiddle_im,
    output logic [  RADIX-1:0][WORD_W-1:0] o_y,           // seven cycles after i_a
    output logic [2*RADIX-1:0]             o_saturated    // with o_y, one bit per component
);

  localparam int unsigned HALF_W = WORD_W / 2;
  localparam int unsigned PART_W = 2 * HALF_W;
  localparam int unsigned Z_W = PART_W + 1;
  localparam int unsigned V_W = Z_W + 2;
  localparam int unsigned PRODUCT_W = V_W + TW_W;
  localparam int unsigned SUM_W = PRODUCT_W + 2;
  localparam int unsigned FRACTION_BITS = 14;
  localparam logic signed [SUM_W-1:0] SAT_MAX = SUM_W'(127);
  localparam logic signed [SUM_W-1:0] SAT_MIN = -SUM_W'(128);

  typedef logic signed [HALF_W-1:0] half_t;  // width follows WORD_W
  typedef logic signed [PART_W-1:0] part_t;  // width follows WORD_W
  typedef logic signed [Z_W-1:0] z_t;  // width follows WORD_W
  typedef logic signed [V_W-1:0] v_t;  // width follows WORD_W
  typedef logic signed [TW_W-1:0] tw_t;  // width follows TW_W
  typedef logic signed [PRODUCT_W-1:0] product_t;  // width follows WORD_W and TW_W
  typedef logic signed [SUM_W-1:0] sum_t;  // width follows WORD_W and TW_W

  // CONJUGATE PRODUCT TERMS
  part_t [RADIX-1:0] xr_rr_r;
  part_t [RADIX-1:0] xi_ri_r;
  part_t [RADIX-1:0] xr_ri_r;
  part_t [RADIX-1:0] xi_rr_r;
  half_t [RADIX-1:0] a_re_r;
  half_t [RADIX-1:0] a_im_r;

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < RADIX; lane++) begin
      xr_rr_r[lane] <= half_t'(i_a[lane][WORD_W-1:HALF_W]) * half_t'(i_b[lane][WORD_W-1:HALF_W]);
      xi_ri_r[lane] <= half_t'(i_a[lane][HALF_W-1:0]) * half_t'(i_b[lane][HALF_W-1:0]);
      xr_ri_r[lane] <= half_t'(i_a[lane][WORD_W-1:HALF_W]) * half_t'(i_b[lane][HALF_W-1:0]);
      xi_rr_r[lane] <= half_t'(i_a[lane][HALF_W-1:0]) * half_t'(i_b[lane][WORD_W-1:HALF_W]);
      a_re_r[lane]  <= half_t'(i_a[lane][WORD_W-1:HALF_W]);
      a_im_r[lane]  <= half_t'(i_a[lane][HALF_W-1:0]);
    end
  end

  // OPERANDS
  z_t [RADIX-1:0] z_re_r;
  z_t [RADIX-1:0] z_im_r;

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < RADIX; lane++) begin
      if (i_fused) begin
        z_re_r[lane] <= z_t'(xr_rr_r[lane]) + z_t'(xi_ri_r[lane]);
        z_im_r[lane] <= z_t'(xr_ri_r[lane]) - z_t'(xi_rr_r[lane]);
      end else begin
        z_re_r[lane] <= z_t'(a_re_r[lane]);
        z_im_r[lane] <= z_t'(a_im_r[lane]);
      end
    end
  end

  // BUTTERFLY SUMS
  v_t [RADIX-1:0] a_re;
  v_t [RADIX-1:0] a_im;
  v_t [RADIX-1:0] v_re_r;
  v_t [RADIX-1:0] v_im_r;

  always_comb begin
    for (int lane = 0; lane < RADIX; lane++) begin
      a_re[lane] = v_t'(z_re_r[lane]);
      a_im[lane] = v_t'(z_im_r[lane]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_radix2) begin
      v_re_r[0] <= a_re[0] + a_re[1];
      v_im_r[0] <= a_im[0] + a_im[1];
      v_re_r[1] <= a_re[0] - a_re[1];
      v_im_r[1] <= a_im[0] - a_im[1];
      v_re_r[2] <= a_re[2] + a_re[3];
      v_im_r[2] <= a_im[2] + a_im[3];
      v_re_r[3] <= a_re[2] - a_re[3];
      v_im_r[3] <= a_im[2] - a_im[3];
    end else begin
      v_re_r[0] <= a_re[0] + a_re[1] + a_re[2] + a_re[3];
      v_im_r[0] <= a_im[0] + a_im[1] + a_im[2] + a_im[3];
      v_re_r[1] <= a_re[0] + a_im[1] - a_re[2] - a_im[3];
      v_im_r[1] <= a_im[0] - a_re[1] - a_im[2] + a_re[3];
      v_re_r[2] <= a_re[0] - a_re[1] + a_re[2] - a_re[3];
      v_im_r[2] <= a_im[0] - a_im[1] + a_im[2] - a_im[3];
      v_re_r[3] <= a_re[0] - a_im[1] - a_re[2] + a_im[3];
      v_im_r[3] <= a_im[0] + a_re[1] - a_im[2] - a_re[3];
    end
  end

  // TWIDDLE PRODUCTS
  product_t [RADIX-1:0] re_re_r;
  product_t [RADIX-1:0] im_im_r;
  product_t [RADIX-1:0] re_im_r;
  product_t [RADIX-1:0] im_re_r;

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < RADIX; lane++) begin
      re_re_r[lane] <= v_re_r[lane] * tw_t'(i_twiddle_re[lane]);
      im_im_r[lane] <= v_im_r[lane] * tw_t'(i_twiddle_im[lane]);
      re_im_r[lane] <= v_re_r[lane] * tw_t'(i_twiddle_im[lane]);
      im_re_r[lane] <= v_im_r[lane] * tw_t'(i_twiddle_re[lane]);
    end
  end

  sum_t [RADIX-1:0] w_re_r;
  sum_t [RADIX-1:0] w_im_r;

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < RADIX; lane++) begin
      w_re_r[lane] <= sum_t'(re_re_r[lane]) - sum_t'(im_im_r[lane]);
      w_im_r[lane] <= sum_t'(re_im_r[lane]) + sum_t'(im_re_r[lane]);
    end
  end

  // ROUND HALF TO EVEN
  // The rounding constant is one below half, plus the lowest kept bit, so a
  // tie goes up only from an odd quotient.
  sum_t             round_below_half;
  sum_t [RADIX-1:0] rounded_re_r;
  sum_t [RADIX-1:0] rounded_im_r;

  assign round_below_half = (sum_t'(1) << (FRACTION_BITS - 1 + 32'(i_shift))) - sum_t'(1);

  function automatic sum_t odd_quotient(input sum_t value, input logic [SHIFT_W-1:0] shift);
    return sum_t'(value[FRACTION_BITS+32'(shift)]);
  endfunction

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < RADIX; lane++) begin
      rounded_re_r[lane] <= w_re_r[lane] + round_below_half + odd_quotient(w_re_r[lane], i_shift);
      rounded_im_r[lane] <= w_im_r[lane] + round_below_half + odd_quotient(w_im_r[lane], i_shift);
    end
  end

  // SHIFT AND SATURATE
  function automatic half_t saturate(input sum_t value);
    if (value > SAT_MAX) begin
      return half_t'(SAT_MAX);
    end else if (value < SAT_MIN) begin
      return half_t'(SAT_MIN);
    end
    return half_t'(value);
  endfunction

  function automatic logic clamped(input sum_t value);
    return (value > SAT_MAX) || (value < SAT_MIN);
  endfunction

  sum_t [RADIX-1:0] scaled_re;
  sum_t [RADIX-1:0] scaled_im;

  always_comb begin
    for (int lane = 0; lane < RADIX; lane++) begin
      scaled_re[lane] = rounded_re_r[lane] >>> (FRACTION_BITS + 32'(i_shift));
      scaled_im[lane] = rounded_im_r[lane] >>> (FRACTION_BITS + 32'(i_shift));
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < RADIX; lane++) begin
      o_y[lane]             <= {saturate(scaled_re[lane]), saturate(scaled_im[lane])};
      o_saturated[2*lane]   <= clamped(scaled_re[lane]);
      o_saturated[2*lane+1] <= clamped(scaled_im[lane]);
    end
  end

endmodule

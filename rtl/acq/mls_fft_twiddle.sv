// Twiddle W(e) from the coarse and fine tables, three register stages.
module mls_fft_twiddle (
    input  logic               i_clk,
    input  logic        [15:0] i_exponent,
    output logic signed [15:0] o_re,
    output logic signed [15:0] o_im
);

  localparam int unsigned TABLE_W = 16;
  localparam int unsigned PRODUCT_W = 2 * TABLE_W;
  localparam int unsigned SUM_W = PRODUCT_W + 1;
  localparam int unsigned FRACTION_BITS = 14;
  localparam logic signed [SUM_W-1:0] ROUND_HALF = SUM_W'(1 << (FRACTION_BITS - 1));

  // TABLE LOOKUP
  logic signed [TABLE_W-1:0] coarse_re;
  logic signed [TABLE_W-1:0] coarse_im;
  logic signed [TABLE_W-1:0] fine_re;
  logic signed [TABLE_W-1:0] fine_im;
  logic signed [TABLE_W-1:0] coarse_re_r;
  logic signed [TABLE_W-1:0] coarse_im_r;
  logic signed [TABLE_W-1:0] fine_re_r;
  logic signed [TABLE_W-1:0] fine_im_r;

  mls_fft_twiddle_rom u_rom (
      .i_coarse   (i_exponent[15:8]),
      .i_fine     (i_exponent[7:0]),
      .o_coarse_re(coarse_re),
      .o_coarse_im(coarse_im),
      .o_fine_re  (fine_re),
      .o_fine_im  (fine_im)
  );

  always_ff @(posedge i_clk) begin
    coarse_re_r <= coarse_re;
    coarse_im_r <= coarse_im;
    fine_re_r   <= fine_re;
    fine_im_r   <= fine_im;
  end

  // PARTIAL PRODUCTS
  logic signed [PRODUCT_W-1:0] re_re_r;
  logic signed [PRODUCT_W-1:0] im_im_r;
  logic signed [PRODUCT_W-1:0] re_im_r;
  logic signed [PRODUCT_W-1:0] im_re_r;

  always_ff @(posedge i_clk) begin
    re_re_r <= coarse_re_r * fine_re_r;
    im_im_r <= coarse_im_r * fine_im_r;
    re_im_r <= coarse_re_r * fine_im_r;
    im_re_r <= coarse_im_r * fine_re_r;
  end

  // ROUND TO 14 FRACTION BITS
  logic signed [SUM_W-1:0] sum_re;
  logic signed [SUM_W-1:0] sum_im;
  logic signed [SUM_W-1:0] rounded_re;
  logic signed [SUM_W-1:0] rounded_im;

  assign sum_re     = SUM_W'(re_re_r) - SUM_W'(im_im_r) + ROUND_HALF;
  assign sum_im     = SUM_W'(re_im_r) + SUM_W'(im_re_r) + ROUND_HALF;
  assign rounded_re = sum_re >>> FRACTION_BITS;
  assign rounded_im = sum_im >>> FRACTION_BITS;

  always_ff @(posedge i_clk) begin
    o_re <= rounded_re[TABLE_W-1:0];
    o_im <= rounded_im[TABLE_W-1:0];
  end

  logic unused_bits;
  assign unused_bits = ^{rounded_re[SUM_W-1:TABLE_W], rounded_im[SUM_W-1:TABLE_W]};

endmodule

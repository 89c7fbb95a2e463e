// Butterfly address and twiddle exponent generator for one pass.
module mls_fft_pass #(
    parameter  int unsigned FFT_POINTS = 65536,
    localparam int unsigned LOG2N      = $clog2(FFT_POINTS),
    localparam int unsigned LQ_W       = 4,
    localparam int unsigned RADIX      = 4
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_start,
    input  logic                        i_flush,
    input  logic                        i_radix2,
    input  logic [ LQ_W-1:0]            i_quarter_log2,  // log2 of a quarter block
    input  logic [LOG2N-1:0]            i_rotation,      // bin offset of the X reads
    output logic                        o_busy,
    output logic                        o_valid,
    output logic                        o_first,
    output logic                        o_last,
    output logic [RADIX-1:0][LOG2N-1:0] o_point,
    output logic [RADIX-1:0][LOG2N-1:0] o_rotated,
    output logic [RADIX-1:0][     15:0] o_exponent
);

  localparam int unsigned COUNT_W = LOG2N - 2;
  localparam logic [COUNT_W-1:0] COUNT_LAST = '1;
  localparam logic [LOG2N-1:0] HALF = LOG2N'(FFT_POINTS / 2);
  localparam logic [LOG2N-1:0] QUARTER = LOG2N'(FFT_POINTS / 4);
  localparam logic [15:0] QUARTER_TURN = 16'h4000;

  // BUTTERFLY COUNTER
  logic               running_r;
  logic               running_nxt;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;

  always_comb begin
    running_nxt = running_r;
    count_nxt   = count_r;
    if (i_flush) begin
      running_nxt = 1'b0;
      count_nxt   = '0;
    end else if (i_start) begin
      running_nxt = 1'b1;
      count_nxt   = '0;
    end else if (running_r) begin
      count_nxt = count_r + 1'b1;
      if (count_r == COUNT_LAST) begin
        running_nxt = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r <= 1'b0;
      count_r   <= '0;
    end else begin
      running_r <= running_nxt;
      count_r   <= count_nxt;
    end
  end

  // POINTS AND EXPONENTS
  logic [LOG2N-1:0]            count_wide;
  logic [LOG2N-1:0]            low_mask;
  logic [LOG2N-1:0]            offset;
  logic [LOG2N-1:0]            base_point;
  logic [     15:0]            step;
  logic [RADIX-1:0][LOG2N-1:0] point;
  logic [RADIX-1:0][LOG2N-1:0] rotated;
  logic [RADIX-1:0][     15:0] exponent;

  assign count_wide = LOG2N'(count_r);

  always_comb begin
    low_mask   = ~({LOG2N{1'b1}} << i_quarter_log2);
    offset     = count_wide & low_mask;
    base_point = ((count_wide & ~low_mask) << 2) | offset;
    if (i_radix2) begin
      step        = 16'(count_wide) << (16 - LOG2N);
      point[0]    = count_wide;
      point[1]    = count_wide | HALF;
      point[2]    = count_wide | QUARTER;
      point[3]    = count_wide | HALF | QUARTER;
      exponent[0] = '0;
      exponent[1] = step;
      exponent[2] = '0;
      exponent[3] = step + QUARTER_TURN;
    end else begin
      step        = 16'(offset) << (LQ_W'(14) - i_quarter_log2);
      point[0]    = base_point;
      point[1]    = base_point | (LOG2N'(1) << i_quarter_log2);
      point[2]    = base_point | (LOG2N'(2) << i_quarter_log2);
      point[3]    = base_point | (LOG2N'(3) << i_quarter_log2);
      exponent[0] = '0;
      exponent[1] = step;
      exponent[2] = step << 1;
      exponent[3] = step + (step << 1);
    end
    for (int lane = 0; lane < RADIX; lane++) begin
      rotated[lane] = point[lane] + i_rotation;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
      o_first <= 1'b0;
      o_last  <= 1'b0;
    end else begin
      o_valid <= running_r && !i_flush;
      o_first <= running_r && (count_r == '0);
      o_last  <= running_r && (count_r == COUNT_LAST);
    end
  end

  always_ff @(posedge i_clk) begin
    o_point    <= point;
    o_rotated  <= rotated;
    o_exponent <= exponent;
  end

  assign o_busy = running_r;

`ifndef SYNTHESIS
  // ASSERTIONS
  property p_start_when_idle;
    @(posedge i_clk) disable iff (!i_rst_n) i_start |-> !running_r;
  endproperty
  a_start_when_idle :
  assert property (p_start_when_idle);

  property p_quarter_in_range;
    @(posedge i_clk) disable iff (!i_rst_n) i_start && !i_radix2 |-> (32'(i_quarter_log2) + 2 <= LOG2N);
  endproperty
  a_quarter_in_range :
  assert property (p_quarter_in_range);
`endif

endmodule

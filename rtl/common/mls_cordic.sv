// Pipelined CORDIC in vectoring and linear modes, one iteration per stage.
module mls_cordic
  import mls_loop_pkg::*;
#(
    parameter int unsigned WIDTH = CORDIC_W,
    parameter int unsigned ITER  = CORDIC_ITER
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_valid,
    input  cordic_op_e              i_op,
    input  logic signed [WIDTH-1:0] i_x,
    input  logic signed [WIDTH-1:0] i_y,
    output logic                    o_valid,
    output logic signed [WIDTH-1:0] o_x,
    output logic signed [     31:0] o_z
);

  localparam logic [31:0] HALF_CYCLE = 32'h8000_0000;

  // ANGLE TABLE
  // atan(2^-i) in cycles x 2^32, rounded to nearest
  localparam logic [19:0][31:0] ATAN_TABLE = {
    32'd1304,
    32'd2608,
    32'd5215,
    32'd10430,
    32'd20861,
    32'd41722,
    32'd83443,
    32'd166886,
    32'd333772,
    32'd667544,
    32'd1335087,
    32'd2670163,
    32'd5340245,
    32'd10679838,
    32'd21354465,
    32'd42667331,
    32'd85004756,
    32'd167458907,
    32'd316933406,
    32'd536870912
  };

  // STAGE REGISTERS
  logic                    valid_r [ITER+1];
  logic                    linear_r[ITER+1];
  logic signed [WIDTH-1:0] x_r     [ITER+1];
  logic signed [WIDTH-1:0] y_r     [ITER+1];
  logic signed [     31:0] z_r     [ITER+1];

  // PRE-ROTATION
  logic                    negate;
  logic signed [WIDTH-1:0] x_pre;
  logic signed [WIDTH-1:0] y_pre;
  logic signed [     31:0] z_pre;

  always_comb begin
    negate = (i_op != CORDIC_DIVIDE) && i_x[WIDTH-1];
    x_pre  = negate ? -i_x : i_x;
    y_pre  = negate ? -i_y : i_y;
    z_pre  = (negate && (i_op == CORDIC_ATAN2)) ? HALF_CYCLE : '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r[0] <= 1'b0;
    end else begin
      valid_r[0] <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      linear_r[0] <= (i_op == CORDIC_DIVIDE);
      x_r[0]      <= x_pre;
      y_r[0]      <= y_pre;
      z_r[0]      <= z_pre;
    end
  end

  // ITERATIONS
  for (genvar i = 0; i < ITER; i++) begin : g_iter
    logic                    up;
    logic signed [WIDTH-1:0] x_shift;
    logic signed [WIDTH-1:0] y_shift;
    logic signed [     31:0] step;

    always_comb begin
      up      = !y_r[i][WIDTH-1];
      x_shift = x_r[i] >>> i;
      y_shift = y_r[i] >>> i;
      step    = linear_r[i] ? (32'sd1 <<< (30 - i)) : $signed(ATAN_TABLE[i]);
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        valid_r[i+1] <= 1'b0;
      end else begin
        valid_r[i+1] <= valid_r[i];
      end
    end

    always_ff @(posedge i_clk) begin
      if (valid_r[i]) begin
        linear_r[i+1] <= linear_r[i];
        if (linear_r[i]) begin
          x_r[i+1] <= x_r[i];
        end else if (up) begin
          x_r[i+1] <= x_r[i] + y_shift;
        end else begin
          x_r[i+1] <= x_r[i] - y_shift;
        end
        y_r[i+1] <= up ? (y_r[i] - x_shift) : (y_r[i] + x_shift);
        z_r[i+1] <= up ? (z_r[i] + step) : (z_r[i] - step);
      end
    end
  end

  assign o_valid = valid_r[ITER];
  assign o_x     = x_r[ITER];
  assign o_z     = z_r[ITER];

`ifndef SYNTHESIS
  initial begin
    assert (ITER <= 20)
    else $error("the angle table holds 20 iterations");
  end

  property p_divisor_positive;
    @(posedge i_clk) disable iff (!i_rst_n) (i_valid && (i_op == CORDIC_DIVIDE)) |-> !i_x[WIDTH-1];
  endproperty
  a_divisor_positive :
  assert property (p_divisor_positive);
`endif

endmodule

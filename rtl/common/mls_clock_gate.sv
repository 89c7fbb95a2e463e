// Latch-based clock gate wrapper, kept for gated clocks and instantiated by no unit.
module mls_clock_gate (
  input  logic i_clk,
  input  logic i_enable,
  input  logic i_test_enable,
  output logic o_clk
);

  logic enable_latch;

  always_latch begin
    if (!i_clk) begin
      enable_latch = i_enable || i_test_enable;
    end
  end

  assign o_clk = i_clk && enable_latch;

endmodule

// Cover points of the sample formats.
module mls_cover_format #(
    parameter int unsigned SAMPLE_WIDTH = 4
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_enable,
    input logic i_pop,
    input logic i_format
);

  logic popped;
  logic four_bit;

  assign popped   = i_enable && i_pop;
  assign four_bit = SAMPLE_WIDTH == 4;

  // These are cover properties rather than a covergroup, because the simulator samples a
  // covergroup bound into both front-end ports from the L2 port's signals for both.
  c_two_bit_offset : cover property (@(posedge i_clk) disable iff (!i_rst_n) popped && !four_bit && !i_format);
  c_two_bit_sign_magnitude : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      popped && !four_bit && i_format);
  c_four_bit_offset : cover property (@(posedge i_clk) disable iff (!i_rst_n) popped && four_bit && !i_format);
  c_four_bit_sign_magnitude : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      popped && four_bit && i_format);

endmodule

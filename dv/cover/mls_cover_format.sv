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

  logic [1:0] kind;  // 0, 1: 2-bit offset and sign-magnitude; 2, 3: the same at 4 bits

  assign kind = {1'(SAMPLE_WIDTH == 4), i_format};

  covergroup cg_format @(posedge i_clk);
    cp_kind : coverpoint kind iff (i_rst_n && i_enable && i_pop) {
      bins kind[] = {[0 : 3]};
    }
  endgroup

  cg_format formats = new;

endmodule

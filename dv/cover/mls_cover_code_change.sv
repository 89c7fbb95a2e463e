// Cover points of a set with new code fields meeting a pending state load.
module mls_cover_code_change
  import mls_pkg::*;
(
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   i_code_change[SLOTS],
    input chan_cfg_t              i_chan_cfg   [SLOTS],
    input logic       [SLOTS-1:0] i_load_pending
);

  logic placed;
  logic fetched;

  always_comb begin
    placed  = 1'b0;
    fetched = 1'b0;
    for (int s = 0; s < int'(SLOTS); s++) begin
      if (i_code_change[s] && i_load_pending[s]) begin
        if (i_chan_cfg[s].signal_type == SIG_L2C) begin
          placed = 1'b1;
        end else begin
          fetched = 1'b1;
        end
      end
    end
  end

  c_code_change_placed : cover property (@(posedge i_clk) disable iff (!i_rst_n) placed);
  c_code_change_fetched : cover property (@(posedge i_clk) disable iff (!i_rst_n) fetched);

endmodule

// Cover point of a peak window across the code-phase wrap.
module mls_cover_peak_wrap #(
    parameter int unsigned POINT_W = 16,
    parameter int unsigned DEPTH   = 8
) (
    input logic                          i_clk,
    input logic                          i_rst_n,
    input logic                          i_valid,
    input logic [DEPTH-1:0]              i_list_valid,
    input logic [DEPTH-1:0]              i_in_window,
    input logic [DEPTH-1:0][POINT_W-1:0] i_list_tau,
    input logic [POINT_W-1:0]            i_tau,
    input logic [POINT_W-1:0]            i_window
);

  // a point and a listed entry in one window on opposite sides of point 0
  logic [DEPTH-1:0] across;

  always_comb begin
    for (int j = 0; j < DEPTH; j++) begin
      across[j] = i_list_valid[j] && i_in_window[j]
               && (((i_tau < i_window) && (i_list_tau[j] > i_tau + i_window))
               || ((i_list_tau[j] < i_window) && (i_tau > i_list_tau[j] + i_window)));
    end
  end

  c_peak_wrap : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && |across);

endmodule

// Cover points of a dump meeting a host commit of its channel settings.
module mls_cover_reprogram #(
    parameter int unsigned LANES = 2
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic [LANES-1:0] i_boundary_frozen,  // boundary of a channel with a committed set
    input logic [LANES-1:0] i_boundary_held,    // that set committed on the boundary's own sample
    input logic [LANES-1:0] i_boundary_commit   // commit write in the boundary's cycle
);

  c_dump_meets_commit : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      |(i_boundary_frozen & i_boundary_held));
  c_dump_meets_write : cover property (@(posedge i_clk) disable iff (!i_rst_n) |i_boundary_commit);

endmodule

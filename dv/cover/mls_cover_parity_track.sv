// Cover point of a parity-marked dump in TRACK.
module mls_cover_parity_track
  import mls_pkg::*;
(
    input logic  i_clk,
    input logic  i_rst_n,
    input logic  i_dump_valid[LANES],
    input logic  i_dump_pop  [LANES],
    input dump_t i_dump      [LANES]
);

  logic [LANES-1:0] parity_track;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      parity_track[lane] = i_dump_valid[lane] && i_dump_pop[lane] && i_dump[lane].parity
                        && (i_dump[lane].status.state == ST_TRACK);
    end
  end

  c_parity_mid_track : cover property (@(posedge i_clk) disable iff (!i_rst_n) |parity_track);

endmodule

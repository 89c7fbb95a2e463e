// Cover point of a front-end gap inside a capture dwell.
module mls_cover_capture_gap
  import mls_acq_pkg::*;
(
    input logic       i_clk,
    input logic       i_rst_n,
    input cap_state_e i_state,
    input logic       i_take,
    input logic       i_bad
);

  c_gap_in_dwell : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_take && (i_state == CAP_RUN) && i_bad);

endmodule

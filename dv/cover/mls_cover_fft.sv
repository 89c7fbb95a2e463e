// Cover points of the FFT pass kinds.
module mls_cover_fft
  import mls_acq_pkg::*;
(
    input logic       i_clk,
    input logic       i_rst_n,
    input fft_phase_e i_phase,
    input logic       i_setup_first,
    input logic       i_setup_last,
    input logic       i_setup_radix2,
    input logic       i_setup_fused,
    input logic       i_start
);

  c_replica_first : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start && (i_phase == PH_REPLICA) && i_setup_first);
  c_capture_first : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start && (i_phase == PH_CAPTURE) && i_setup_first);
  c_bin_fused : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start && (i_phase == PH_BIN) && i_setup_fused);
  c_bin_last : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start && (i_phase == PH_BIN) && i_setup_last);
  c_middle : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start && !i_setup_first && !i_setup_last);
  c_radix2 : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_start && i_setup_radix2);
  c_radix4_first : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start && i_setup_first && !i_setup_radix2);

endmodule

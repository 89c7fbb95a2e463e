// Keeps the strongest dwell of a round or sweep and counts detections against M of N.
module mls_verify_tally
  import mls_pkg::*;
  import mls_verify_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_restart,
    input  logic                   i_decided,      // a dwell's decision is on the inputs
    input  logic                   i_sweep,        // ten dwells of the CL stage per round
    input  logic                   i_dwell_bad,
    input  logic                   i_pass,
    input  logic [     CELL_W-1:0] i_index,
    input  logic [      ACC_W-1:0] i_acc_i,
    input  logic [      ACC_W-1:0] i_acc_q,
    input  logic [    POWER_W-1:0] i_power,
    input  logic                   i_lean,
    input  logic [            3:0] i_m,
    input  logic [            3:0] i_n,
    output logic                   o_round_done,
    output logic                   o_success,
    output logic                   o_failure,
    output logic [     CELL_W-1:0] o_final_index,
    output logic [    ROUND_W-1:0] o_final_bin,
    output logic [            3:0] o_rounds,
    output logic [            3:0] o_detections,
    output logic [            3:0] o_bad_rounds,
    output logic [  DWELL_MAX-1:0] o_detect_bits,
    output logic [  DWELL_MAX-1:0] o_bad_bits,
    output logic                   o_confirmed,
    output logic [     CELL_W-1:0] o_best_index,
    output logic                   o_best_lean,
    output logic [      BIN_W-1:0] o_best_bin,
    output logic [CL_PERIOD_W-1:0] o_best_cand,
    output logic [      ACC_W-1:0] o_best_i,
    output logic [      ACC_W-1:0] o_best_q
);

  // STRONGEST DWELL OF THE ROUND
  // Strictly greater replaces, so the earlier dwell wins a tie.
  logic [ROUND_W-1:0] round_bin_r;  // dwells of the round already decided
  logic [POWER_W-1:0] round_power_r;
  logic               round_pass_r;
  logic               round_bad_r;
  logic [ CELL_W-1:0] round_index_r;
  logic               round_lean_r;
  logic               final_lean;
  logic [ROUND_W-1:0] round_best_r;
  logic [  ACC_W-1:0] round_i_r;
  logic [  ACC_W-1:0] round_q_r;
  logic               round_last;
  logic               round_take;
  logic               final_pass;
  logic               final_bad;
  logic [  ACC_W-1:0] final_i;
  logic [  ACC_W-1:0] final_q;

  assign round_last    = (round_bin_r == ROUND_W'(i_sweep ? SWEEP_DWELLS - 1 : BINS - 1));
  assign round_take    = (round_bin_r == '0) || (i_power > round_power_r);
  assign final_pass    = round_take ? i_pass : round_pass_r;
  assign o_final_index = round_take ? i_index : round_index_r;
  assign o_final_bin   = round_take ? round_bin_r : round_best_r;
  assign final_lean    = round_take ? i_lean : round_lean_r;
  assign final_i       = round_take ? i_acc_i : round_i_r;
  assign final_q       = round_take ? i_acc_q : round_q_r;
  assign final_bad     = ((round_bin_r != '0) && round_bad_r) || i_dwell_bad;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      round_bin_r <= '0;
    end else if (i_restart) begin
      round_bin_r <= '0;
    end else if (i_decided) begin
      round_bin_r <= round_last ? '0 : round_bin_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_decided) begin
      round_power_r <= round_take ? i_power : round_power_r;
      round_pass_r  <= final_pass;
      round_bad_r   <= final_bad;
      round_index_r <= o_final_index;
      round_lean_r  <= final_lean;
      round_best_r  <= o_final_bin;
      round_i_r     <= final_i;
      round_q_r     <= final_q;
    end
  end

  // M OF N
  logic [            3:0] dwells_r;
  logic [            3:0] detections_r;
  logic [            3:0] bad_count_r;
  logic [  DWELL_MAX-1:0] detect_bits_r;
  logic [  DWELL_MAX-1:0] bad_bits_r;
  logic                   confirmed_r;
  logic [     CELL_W-1:0] best_index_r;
  logic                   best_lean_r;
  logic [      BIN_W-1:0] best_bin_r;
  logic [      ACC_W-1:0] best_i_r;
  logic [      ACC_W-1:0] best_q_r;
  logic [CL_PERIOD_W-1:0] best_cand_r;  // CL candidate of the last sweep
  logic [CL_PERIOD_W-1:0] final_cand;
  logic [            7:0] final_slot;
  logic                   detect;
  logic [            3:0] dwells_nxt;
  logic [            3:0] detections_nxt;

  assign o_round_done = i_decided && round_last;
  assign final_slot = {1'b0, o_final_bin, CELL_W'(0)} + 8'(o_final_index);
  assign final_cand     = CL_PERIOD_W'((final_slot >= 8'(CL_PERIODS)) ?
                                       final_slot - 8'(CL_PERIODS) : final_slot);
  assign detect = final_pass && !final_bad;
  assign dwells_nxt = dwells_r + 1'b1;
  assign detections_nxt = detections_r + 4'(detect);
  assign o_success = detections_nxt >= i_m;
  assign o_failure = (5'(detections_nxt) + 5'(i_n) - 5'(dwells_nxt)) < 5'(i_m);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dwells_r      <= '0;
      detections_r  <= '0;
      bad_count_r   <= '0;
      detect_bits_r <= '0;
      bad_bits_r    <= '0;
      confirmed_r   <= 1'b0;
      best_index_r  <= '0;
      best_lean_r   <= 1'b0;
      best_bin_r    <= BIN_W'(1);
      best_i_r      <= '0;
      best_q_r      <= '0;
      best_cand_r   <= '0;
    end else if (i_restart) begin
      dwells_r      <= '0;
      detections_r  <= '0;
      bad_count_r   <= '0;
      detect_bits_r <= '0;
      bad_bits_r    <= '0;
      confirmed_r   <= 1'b0;
      best_index_r  <= '0;
      best_lean_r   <= 1'b0;
      best_bin_r    <= BIN_W'(1);
      best_i_r      <= '0;
      best_q_r      <= '0;
      best_cand_r   <= '0;
    end else if (o_round_done) begin
      dwells_r                <= dwells_nxt;
      detections_r            <= detections_nxt;
      bad_count_r             <= bad_count_r + 4'(final_bad);
      detect_bits_r[dwells_r] <= detect;
      bad_bits_r[dwells_r]    <= final_bad;
      confirmed_r             <= o_success;
      best_index_r            <= o_final_index;
      best_lean_r             <= final_lean;
      best_bin_r              <= BIN_W'(o_final_bin);
      best_cand_r             <= final_cand;
      best_i_r                <= final_i;
      best_q_r                <= final_q;
    end
  end

  assign o_rounds      = dwells_r;
  assign o_detections  = detections_r;
  assign o_bad_rounds  = bad_count_r;
  assign o_detect_bits = detect_bits_r;
  assign o_bad_bits    = bad_bits_r;
  assign o_confirmed   = confirmed_r;
  assign o_best_index  = best_index_r;
  assign o_best_lean   = best_lean_r;
  assign o_best_bin    = best_bin_r;
  assign o_best_cand   = best_cand_r;
  assign o_best_i      = best_i_r;
  assign o_best_q      = best_q_r;

`ifndef SYNTHESIS
  // Rounds not yet run carry no detection or bad-sample bit.
  property p_bits_within_rounds;
    @(posedge i_clk) disable iff (!i_rst_n) ((detect_bits_r | bad_bits_r) >> dwells_r) == '0;
  endproperty
  a_bits_within_rounds :
  assert property (p_bits_within_rounds);
`endif

endmodule

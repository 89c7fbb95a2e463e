// Steps the CL generator of a CL search from period start to period start.
module mls_verify_lfsr
  import mls_pkg::*;
  import mls_verify_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_setup,         // restart both generators
    input  logic [       31:0] i_setup_state,   // CL state at the setup position
    input  logic [       19:0] i_setup_count,
    input  logic [ CHIP_W-1:0] i_setup_pair,
    input  logic               i_cl,            // step the CL generator toward its goal once known
    input  logic [       31:0] i_cl_taps,
    input  logic [       31:0] i_cl_init,
    input  logic [       19:0] i_cl_len,
    input  logic [ CHIP_W-1:0] i_pairs,         // CM chips per code period
    input  logic               i_goal_set,      // period start of the first dwell known
    input  logic [EPOCH_W-1:0] i_goal_epoch,
    input  logic               i_period_end,    // a dwell ends, the goal moves one period
    input  logic               i_freeze,        // last round decided
    output logic               o_cl_at_goal,
    output logic [       31:0] o_cl_state,
    output logic [       19:0] o_cl_count,
    output logic [EPOCH_W-1:0] o_frozen_epoch,
    output logic [ CHIP_W-1:0] o_frozen_pair,
    output logic [       19:0] o_frozen_count
);

  // GENERATOR STEP
  logic [31:0] cl_next;
  logic        unused_neg;
  logic        unused_data_neg;
  logic        unused_chip;

  mls_code_gen u_cl_gen (
      .i_frac      (32'd0),
      .i_chip_mod33(6'd0),
      .i_tmboc_mask(33'd0),
      .i_pilot_bit (1'b0),
      .i_data_bit  (1'b0),
      .o_pilot_neg (unused_neg),
      .o_data_neg  (unused_data_neg),
      .i_lfsr_state(o_cl_state),
      .i_lfsr_taps (i_cl_taps),
      .o_lfsr_next (cl_next),
      .o_lfsr_chip (unused_chip)
  );

  // GOAL
  // The goal follows the period starts of the dwells. When the last round is
  // decided the position is frozen, and the load count is formed from it.
  logic [EPOCH_W-1:0] goal_r;
  logic               goal_known_r;
  logic               cl_run;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      goal_r       <= '0;
      goal_known_r <= 1'b0;
    end else if (i_setup) begin
      goal_r       <= '0;
      goal_known_r <= 1'b0;
    end else if (i_goal_set) begin
      goal_r       <= i_goal_epoch;
      goal_known_r <= 1'b1;
    end else if (i_period_end) begin
      goal_r <= goal_r + 1'b1;
    end
  end

  assign cl_run = i_cl && goal_known_r;

  // CL POSITION
  // The position counts periods and CM chips from the start of the capture's
  // own code period, or of the estimate's period for a reacquisition.
  logic [       31:0] cl_state_r;
  logic [       19:0] cl_count_r;
  logic [EPOCH_W-1:0] epoch_r;
  logic [ CHIP_W-1:0] pair_r;
  logic               cl_step;

  assign o_cl_at_goal = (epoch_r == goal_r) && (pair_r == '0);
  assign cl_step      = cl_run && !o_cl_at_goal;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cl_state_r <= '0;
      cl_count_r <= '0;
      epoch_r    <= '0;
      pair_r     <= '0;
    end else if (i_setup) begin
      cl_state_r <= i_setup_state;
      cl_count_r <= i_setup_count;
      epoch_r    <= '0;
      pair_r     <= i_setup_pair;
    end else if (cl_step) begin
      if (cl_count_r + 20'd1 == i_cl_len) begin
        cl_state_r <= i_cl_init;
        cl_count_r <= '0;
      end else begin
        cl_state_r <= cl_next;
        cl_count_r <= cl_count_r + 20'd1;
      end
      if (pair_r == i_pairs - 1'b1) begin
        pair_r  <= '0;
        epoch_r <= epoch_r + 1'b1;
      end else begin
        pair_r <= pair_r + 1'b1;
      end
    end
  end

  assign o_cl_state = cl_state_r;
  assign o_cl_count = cl_count_r;

  always_ff @(posedge i_clk) begin
    if (i_freeze) begin
      o_frozen_epoch <= epoch_r;
      o_frozen_pair  <= pair_r;
      o_frozen_count <= cl_count_r;
    end
  end

  logic unused_bits;
  assign unused_bits = ^{unused_neg, unused_data_neg, unused_chip};

`ifndef SYNTHESIS
  property p_goal_ahead;
    @(posedge i_clk) disable iff (!i_rst_n)
      cl_run && !i_setup && (epoch_r == goal_r) |-> (pair_r == '0);
  endproperty
  a_goal_ahead :
  assert property (p_goal_ahead);

  property p_count_in_cycle;
    @(posedge i_clk) disable iff (!i_rst_n) cl_run && !i_setup |-> (cl_count_r < i_cl_len);
  endproperty
  a_count_in_cycle :
  assert property (p_count_in_cycle);
`endif

endmodule

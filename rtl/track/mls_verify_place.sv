// Places the eight CL generators of a CL-stage dwell by jumps from CL_INIT.
module mls_verify_place
  import mls_pkg::*;
  import mls_verify_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_restart,         // new stage start, first dwell of a sweep
    input  logic                     i_first,           // phase at the stage start on i_epoch
    input  logic                     i_next,            // phase of the next dwell requested
    input  logic                     i_phase_valid,     // phase of the next dwell on i_epoch
    input  logic [EPOCH_W-1:0]       i_epoch,
    input  logic [ CHIP_W-1:0]       i_chip,
    input  logic                     i_consume,         // bank read at a dwell start
    input  logic                     i_drain,           // task stopped, finish the jumps in flight
    input  logic [ CHIP_W-1:0]       i_pairs,           // CM chips per period
    input  logic [       31:0]       i_cl_taps,
    input  logic [       31:0]       i_cl_init,
    input  logic [       19:0]       i_cl_len,
    output logic                     o_jump_valid,
    output logic [       31:0]       o_jump_taps,
    output logic [       31:0]       o_jump_init,
    output logic [       19:0]       o_jump_length,
    output logic [       19:0]       o_jump_position,
    output logic [ CELL_W-1:0]       o_jump_cell,
    input  logic                     i_jump_accept,
    input  logic                     i_jump_rsp_valid,
    input  logic [       31:0]       i_jump_rsp_state,
    input  logic [ CELL_W-1:0]       i_jump_rsp_cell,
    output logic                     o_pending,         // waiting for the next dwell's phase
    output logic                     o_busy,
    output logic                     o_ready,
    output logic                     o_quiet,           // no jump in flight
    output logic [EPOCH_W-1:0]       o_start_epoch,
    output logic [  CELLS-1:0][31:0] o_state,
    output logic [  CELLS-1:0][19:0] o_count
);

  logic                         pending_r;
  logic                         busy_r;
  logic                         ready_r;
  logic [       CELL_W:0]       issued_r;
  logic [       CELL_W:0]       answered_r;
  logic [    ROUND_W-1:0]       slot_r;  // dwell of the sweep being placed
  logic [    EPOCH_W-1:0]       start_epoch_r;
  logic [    EPOCH_W-1:0]       epoch_r;
  logic [     CHIP_W-1:0]       chip_r;
  logic [      CELLS-1:0][31:0] state_r;
  logic [      CELLS-1:0][19:0] count_r;

  // CL POSITION OF A CELL
  // Candidate 8 slot + cell, read modulo 75, moved on by the periods since the stage start.
  logic [    EPOCH_W-1:0]       periods;
  logic [            8:0]       sum;
  logic [CL_PERIOD_W-1:0]       period;
  logic [           19:0]       position;

  assign periods = epoch_r - start_epoch_r;
  assign sum = 9'({slot_r, CELL_W'(0)}) + 9'(issued_r[CELL_W-1:0]) + 9'(periods);

  always_comb begin
    if (sum >= 9'(3 * CL_PERIODS)) begin
      period = CL_PERIOD_W'(sum - 9'(3 * CL_PERIODS));
    end else if (sum >= 9'(2 * CL_PERIODS)) begin
      period = CL_PERIOD_W'(sum - 9'(2 * CL_PERIODS));
    end else if (sum >= 9'(CL_PERIODS)) begin
      period = CL_PERIOD_W'(sum - 9'(CL_PERIODS));
    end else begin
      period = CL_PERIOD_W'(sum);
    end
  end

  assign position        = 20'(period) * 20'(i_pairs) + 20'(chip_r >> 1);

  // JUMPS
  assign o_jump_valid    = busy_r && (issued_r < (CELL_W + 1)'(CELLS)) && !i_drain;
  assign o_jump_taps     = i_cl_taps;
  assign o_jump_init     = i_cl_init;
  assign o_jump_length   = i_cl_len;
  assign o_jump_position = position;
  assign o_jump_cell     = issued_r[CELL_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r  <= 1'b0;
      busy_r     <= 1'b0;
      ready_r    <= 1'b0;
      issued_r   <= '0;
      answered_r <= '0;
      slot_r     <= '0;
    end else begin
      if (i_restart) begin
        pending_r <= 1'b0;
        ready_r   <= 1'b0;
        slot_r    <= '0;
      end else if (i_first) begin
        busy_r     <= 1'b1;
        issued_r   <= '0;
        answered_r <= '0;
      end else if (i_next) begin
        pending_r <= 1'b1;
        slot_r    <= (slot_r == ROUND_W'(SWEEP_DWELLS - 1)) ? '0 : slot_r + 1'b1;
      end else if (pending_r && i_phase_valid) begin
        pending_r  <= 1'b0;
        busy_r     <= 1'b1;
        issued_r   <= '0;
        answered_r <= '0;
      end else if (i_consume) begin
        ready_r <= 1'b0;
      end

      if (o_jump_valid && i_jump_accept) begin
        issued_r <= issued_r + 1'b1;
      end
      if (i_jump_rsp_valid) begin
        answered_r <= answered_r + 1'b1;
      end
      if (busy_r && i_jump_rsp_valid && (answered_r == (CELL_W + 1)'(CELLS - 1))) begin
        busy_r  <= 1'b0;
        ready_r <= !i_drain;
      end

      if (i_drain) begin
        pending_r <= 1'b0;
        ready_r   <= 1'b0;
        if (o_quiet) begin
          busy_r <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_first) begin
      start_epoch_r <= i_epoch;
      epoch_r       <= i_epoch;
      chip_r        <= i_chip;
    end else if (pending_r && i_phase_valid) begin
      epoch_r <= i_epoch;
      chip_r  <= i_chip;
    end
    if (o_jump_valid && i_jump_accept) begin
      count_r[o_jump_cell] <= position;
    end
    if (i_jump_rsp_valid) begin
      state_r[i_jump_rsp_cell] <= i_jump_rsp_state;
    end
  end

  assign o_pending     = pending_r;
  assign o_busy        = busy_r;
  assign o_ready       = ready_r;
  assign o_quiet       = (issued_r == answered_r);
  assign o_start_epoch = start_epoch_r;
  assign o_state       = state_r;
  assign o_count       = count_r;

`ifndef SYNTHESIS
  property p_periods_small;
    @(posedge i_clk) disable iff (!i_rst_n) o_jump_valid |-> (periods < EPOCH_W'(150));
  endproperty
  a_periods_small :
  assert property (p_periods_small);

  property p_answers_expected;
    @(posedge i_clk) disable iff (!i_rst_n) i_jump_rsp_valid |-> !o_quiet;
  endproperty
  a_answers_expected :
  assert property (p_answers_expected);

  property p_one_placement;
    @(posedge i_clk) disable iff (!i_rst_n) (i_first || i_next) |-> !busy_r && o_quiet;
  endproperty
  a_one_placement :
  assert property (p_one_placement);
`endif

endmodule

// CL generators of a task: the start state of a CL search and the cell placements of a CL stage.
module mls_verify_generators
  import mls_pkg::*;
  import mls_verify_pkg::*;
(
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic                     i_tick,
    input task_state_e              i_state,
    input logic                     i_cl,            // the task is a CL search
    input logic        [      19:0] i_origin_count,  // CL count at the origin CM chip
    input logic        [CHIP_W-1:0] i_origin_pair,
    input logic        [      31:0] i_cl_taps,
    input logic        [      31:0] i_cl_init,
    input logic        [      19:0] i_cl_len,
    input logic        [CHIP_W-1:0] i_code_len,      // composite chips
    input logic        [      31:0] i_dwell,
    input logic                     i_round_done,

    // FRAME AND PROPAGATION
    input logic                 i_run,
    input logic                 i_first,
    input logic                 i_frame_first,
    input logic                 i_frame_last,
    input logic                 i_frame_init,
    input logic                 i_prop_done,
    input logic                 i_prop_busy,
    input logic   [EPOCH_W-1:0] i_prop_epoch,
    input logic   [ CHIP_W-1:0] i_prop_chip,
    input stime_t               i_prop_target,

    // JUMP ENGINE
    output logic              o_jump_valid,
    output logic [      31:0] o_jump_taps,
    output logic [      31:0] o_jump_init,
    output logic [      19:0] o_jump_length,
    output logic [      19:0] o_jump_position,
    output logic [CELL_W-1:0] o_jump_cell,
    input  logic              i_jump_accept,
    input  logic              i_jump_rsp_valid,
    input  logic [      31:0] i_jump_rsp_state,
    input  logic [CELL_W-1:0] i_jump_rsp_cell,

    // CL SEARCH
    output logic               o_lfsr_ready,    // CL state of the first dwell known
    output logic [       31:0] o_cl_state,
    output logic [       19:0] o_cl_count,
    output logic [EPOCH_W-1:0] o_frozen_epoch,
    output logic [ CHIP_W-1:0] o_frozen_pair,
    output logic [       19:0] o_frozen_count,

    // CL STAGE
    output logic                       o_place_ready,
    output logic                       o_place_quiet,
    output logic                       o_place_busy,
    output logic                       o_place_launch,
    output stime_t                     o_place_target,
    output logic                       o_dwell_start,
    output logic   [EPOCH_W-1:0]       o_cl_start_epoch,
    output logic   [  CELLS-1:0][31:0] o_bank_state,      // generators placed for the next dwell
    output logic   [  CELLS-1:0][19:0] o_bank_count,
    output logic   [ CHIP_W-1:0]       o_pairs
);

  // CL POSITION OF A CL SEARCH
  logic              cl_run;
  logic              cl_at_goal;
  logic              search_jump_valid;
  logic [      19:0] search_jump_position;

  assign cl_run = i_cl && ((i_state == TASK_WAIT_CODE) || (i_state == TASK_PROP_START) ||
                           (i_state == TASK_ALIGN) || (i_state == TASK_PROP_BASE) ||
                           (i_state == TASK_FETCH) || (i_state == TASK_ARM) ||
                           ((i_state == TASK_DWELL) && !i_round_done));
  assign o_lfsr_ready = !i_cl || cl_at_goal;
  assign o_pairs = i_code_len >> 1;

  mls_verify_lfsr u_lfsr (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_setup(i_state == TASK_SETUP),
      .i_setup_count(i_origin_count),
      .i_setup_pair(i_origin_pair),
      .i_cl(cl_run),
      .i_cl_taps(i_cl_taps),
      .i_cl_init(i_cl_init),
      .i_cl_len(i_cl_len),
      .i_pairs(o_pairs),
      .i_goal_set((i_state == TASK_PROP_BASE) && i_prop_done),
      .i_goal_epoch(i_prop_epoch),
      .i_period_end  (i_tick && ((i_state == TASK_DWELL) || (i_state == TASK_CL_DWELL)) &&
                      i_frame_last),
      .i_freeze(i_round_done),
      .o_jump_valid(search_jump_valid),
      .o_jump_position(search_jump_position),
      .i_jump_accept(i_cl && i_jump_accept),
      .i_jump_rsp_valid(i_cl && i_jump_rsp_valid),
      .i_jump_rsp_state(i_jump_rsp_state),
      .o_cl_at_goal(cl_at_goal),
      .o_cl_state(o_cl_state),
      .o_cl_count(o_cl_count),
      .o_frozen_epoch(o_frozen_epoch),
      .o_frozen_pair(o_frozen_pair),
      .o_frozen_count(o_frozen_count)
  );

  // GENERATOR PLACEMENT
  // The stage places the eight generators of a dwell during the dwell before
  // it, one jump per cell, and the bank is read in the first frame of the dwell.
  logic                place_pending;
  logic                place_jump_valid;
  logic   [      31:0] place_jump_taps;
  logic   [      31:0] place_jump_init;
  logic   [      19:0] place_jump_length;
  logic   [      19:0] place_jump_position;
  logic   [CELL_W-1:0] place_jump_cell;
  stime_t              next_sample_r;

  assign o_dwell_start = i_tick && (i_state == TASK_CL_DWELL) && i_frame_first && !i_frame_init;
  assign o_place_launch = (i_state == TASK_CL_DWELL) && i_run && !i_first && !i_round_done &&
                          !place_pending && !o_place_busy && !o_place_ready && !i_prop_busy;
  assign o_place_target = next_sample_r + stime_t'(i_dwell);

  mls_verify_place u_place (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_restart       (i_state == TASK_CL_SETUP),
      .i_first         ((i_state == TASK_CL_PROP) && i_prop_done),
      .i_next          (o_place_launch),
      .i_phase_valid   (i_prop_done),
      .i_epoch         (i_prop_epoch),
      .i_chip          (i_prop_chip),
      .i_consume       (o_dwell_start || (i_frame_init && i_tick)),
      .i_drain         (i_state == TASK_ABORT),
      .i_pairs         (o_pairs),
      .i_cl_taps       (i_cl_taps),
      .i_cl_init       (i_cl_init),
      .i_cl_len        (i_cl_len),
      .o_jump_valid    (place_jump_valid),
      .o_jump_taps     (place_jump_taps),
      .o_jump_init     (place_jump_init),
      .o_jump_length   (place_jump_length),
      .o_jump_position (place_jump_position),
      .o_jump_cell     (place_jump_cell),
      .i_jump_accept   (!i_cl && i_jump_accept),
      .i_jump_rsp_valid(!i_cl && i_jump_rsp_valid),
      .i_jump_rsp_state(i_jump_rsp_state),
      .i_jump_rsp_cell (i_jump_rsp_cell),
      .o_pending       (place_pending),
      .o_busy          (o_place_busy),
      .o_ready         (o_place_ready),
      .o_quiet         (o_place_quiet),
      .o_start_epoch   (o_cl_start_epoch),
      .o_state         (o_bank_state),
      .o_count         (o_bank_count)
  );

  always_ff @(posedge i_clk) begin
    if (i_state == TASK_CL_SETUP) begin
      next_sample_r <= i_prop_target;
    end else if (o_place_launch) begin
      next_sample_r <= o_place_target;
    end
  end

  // A CL search and a CL stage never share a task, so they share the group's jump port.
  assign o_jump_valid    = i_cl ? search_jump_valid : place_jump_valid;
  assign o_jump_taps     = i_cl ? i_cl_taps : place_jump_taps;
  assign o_jump_init     = i_cl ? i_cl_init : place_jump_init;
  assign o_jump_length   = i_cl ? i_cl_len : place_jump_length;
  assign o_jump_position = i_cl ? search_jump_position : place_jump_position;
  assign o_jump_cell     = i_cl ? '0 : place_jump_cell;

endmodule

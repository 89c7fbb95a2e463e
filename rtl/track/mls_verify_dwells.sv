// Dwells of one correlator group: frame control, dwell decisions, rounds and the fine dwell.
module mls_verify_dwells
  import mls_pkg::*;
  import mls_verify_pkg::*;
(
    input logic                             i_clk,
    input logic                             i_rst_n,
    input logic                             i_tick,
    input logic         [FRAME_W-1:0]       i_frame_cycle,
    input stime_t                           i_time,
    input sample_pair_t                     i_sample,
    input task_state_e                      i_state,
    input logic                             i_start,
    input band_e                            i_band,
    input logic         [       31:0]       i_dwell,
    input logic                             i_init,          // first sample of the dwells
    input logic         [   BINS-1:0][31:0] i_carr_rate,
    input logic                             i_reacq,
    input logic                             i_composite,
    input logic         [        1:0]       i_spacing,
    input stime_t                           i_start_sample,
    input logic         [SCALE_W-1:0]       i_floor_scale,
    input logic         [        3:0]       i_m,
    input logic         [        3:0]       i_n,

    // CORRELATOR RESULTS
    input logic         i_result_valid,
    input cell_result_t i_result,

    // FRAME
    output logic          o_frame_first,
    output logic          o_frame_last,
    output logic          o_run,
    output logic          o_init,
    output logic          o_first,
    output logic          o_last,
    output logic          o_place,
    output logic   [31:0] o_carr_rate,
    output stime_t        o_dwell_end,

    // ROUNDS
    output logic                   o_round_done,
    output logic                   o_success,
    output logic                   o_failure,
    output logic [            3:0] o_rounds,
    output logic [            3:0] o_detections,
    output logic [            3:0] o_bad_rounds,
    output logic [  DWELL_MAX-1:0] o_detect_bits,
    output logic [  DWELL_MAX-1:0] o_bad_bits,
    output logic                   o_confirmed,
    output logic [     CELL_W-1:0] o_best_index,
    output logic [      BIN_W-1:0] o_best_bin,
    output logic [CL_PERIOD_W-1:0] o_best_cand,
    output logic [      ACC_W-1:0] o_best_i,
    output logic [      ACC_W-1:0] o_best_q,

    // CL STAGE, FINE DWELL AND LOAD CELL
    output logic                  o_cl_stage,
    output logic    [ CELL_W-1:0] o_cm_cell,       // the CM stage's load cell
    output logic                  o_cm_lean,
    output logic    [  BIN_W-1:0] o_cm_bin,
    output logic                  o_fine,          // the fine dwell is next or running
    output logic                  o_fine_done,
    output logic                  o_fine_decided,
    output logic                  o_refine,        // a found estimate goes on to it
    output logic    [ CELL_W-1:0] o_fine_index,
    output logic    [ CELL_W-1:0] o_load_index,
    output logic    [ROUND_W-1:0] o_load_bin,
    output logic    [        1:0] o_cell_spacing,
    output offset_t               o_centre,
    output stime_t                o_event_start
);

  // FRAME CONTROL
  logic                cl_stage_r;
  logic [   BIN_W-1:0] cm_bin_r;
  logic [ENERGY_W-1:0] dwell_energy_r;
  logic                dwell_bad_r;
  logic                fine_r;
  logic [   BIN_W-1:0] fine_bin_r;

  mls_verify_frame u_frame (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_tick        (i_tick),
      .i_frame_cycle (i_frame_cycle),
      .i_time        (i_time),
      .i_sample      (i_sample),
      .i_band        (i_band),
      .i_dwell       (i_dwell),
      .i_init        (i_init),
      .i_running     ((i_state == TASK_DWELL) || (i_state == TASK_CL_DWELL)),
      .i_cl_stage    (cl_stage_r),
      .i_carr_rate   (i_carr_rate),
      .i_cm_bin      (fine_r ? fine_bin_r : cm_bin_r),
      .i_hold_bin    (fine_r),
      .o_frame_first (o_frame_first),
      .o_frame_last  (o_frame_last),
      .o_run         (o_run),
      .o_init        (o_init),
      .o_first       (o_first),
      .o_last        (o_last),
      .o_place       (o_place),
      .o_carr_rate   (o_carr_rate),
      .o_dwell_energy(dwell_energy_r),
      .o_dwell_bad   (dwell_bad_r),
      .o_dwell_end   (o_dwell_end)
  );

  // DECISION
  logic               decide_done;
  logic               decide_pass;
  logic [ CELL_W-1:0] decide_index;
  logic [  ACC_W-1:0] decide_i;
  logic [  ACC_W-1:0] decide_q;
  logic [POWER_W-1:0] decide_power;
  logic               decide_lean;
  logic [ CELL_W-1:0] decide_tie;

  mls_verify_decide u_decide (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_result_valid(i_result_valid),
      .i_result      (i_result),
      .i_energy      (dwell_energy_r),
      .i_floor_scale (i_floor_scale),
      .o_done        (decide_done),
      .o_pass        (decide_pass),
      .o_best_index  (decide_index),
      .o_best_i      (decide_i),
      .o_best_q      (decide_q),
      .o_best_power  (decide_power),
      .o_best_lean   (decide_lean),
      .o_tie_index   (decide_tie)
  );

  // ROUND OF THREE BINS OR SWEEP OF TEN DWELLS
  // The fine dwell is decided on its strongest cell alone and is not a round.
  logic               deciding;
  logic               restart;
  logic               best_lean;
  logic [ CELL_W-1:0] final_index;
  logic [ROUND_W-1:0] final_bin;

  assign deciding = ((i_state == TASK_DWELL) || (i_state == TASK_CL_DWELL)) && decide_done &&
                    !fine_r;
  assign restart = (i_state == TASK_SETUP) || (i_state == TASK_CL_ENTER) ||
                   (i_state == TASK_RELOAD);

  mls_verify_tally u_tally (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_restart    (restart),
      .i_decided    (deciding),
      .i_sweep      (cl_stage_r),
      .i_dwell_bad  (dwell_bad_r),
      .i_pass       (decide_pass),
      .i_index      (decide_index),
      .i_acc_i      (decide_i),
      .i_acc_q      (decide_q),
      .i_power      (decide_power),
      .i_lean       (decide_lean),
      .i_m          (i_m),
      .i_n          (i_n),
      .o_round_done (o_round_done),
      .o_success    (o_success),
      .o_failure    (o_failure),
      .o_final_index(final_index),
      .o_final_bin  (final_bin),
      .o_rounds     (o_rounds),
      .o_detections (o_detections),
      .o_bad_rounds (o_bad_rounds),
      .o_detect_bits(o_detect_bits),
      .o_bad_bits   (o_bad_bits),
      .o_confirmed  (o_confirmed),
      .o_best_index (o_best_index),
      .o_best_lean  (best_lean),
      .o_best_bin   (o_best_bin),
      .o_best_cand  (o_best_cand),
      .o_best_i     (o_best_i),
      .o_best_q     (o_best_q)
  );

  // CL STAGE
  // Every cell of the stage sits at the CM stage's load cell and rate.
  logic [CELL_W-1:0] cm_cell_r;
  logic              cm_lean_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cl_stage_r <= 1'b0;
    end else if (i_state == TASK_SETUP) begin
      cl_stage_r <= 1'b0;
    end else if (i_state == TASK_CL_ENTER) begin
      cl_stage_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_state == TASK_CL_ENTER) begin
      cm_cell_r <= o_best_index;
      cm_lean_r <= best_lean;
      cm_bin_r  <= o_best_bin;
    end
  end

  assign o_cl_stage = cl_stage_r;
  assign o_cm_cell  = cm_cell_r;
  assign o_cm_lean  = cm_lean_r;
  assign o_cm_bin   = cm_bin_r;

  // FINE DWELL
  // A found estimate is loaded from one more dwell on cells a sixteenth of a
  // CM chip apart around the best quarter-chip cell, so the load lies inside
  // the pull-in range of the narrowest arm spacing.
  logic                 fine_decided_r;
  logic                 found;
  logic    [       1:0] fine_spacing;
  offset_t              coarse_offset;
  offset_t              centre_r;
  logic    [CELL_W-1:0] fine_index_r;
  stime_t               first_start_r;
  logic    [CELL_W-1:0] fine_cell;

  assign o_refine = i_reacq && !fine_r;
  assign o_fine_done = (i_state == TASK_DWELL) && fine_r && decide_done;
  assign found = (i_state == TASK_DWELL) && o_round_done && o_success && o_refine;
  assign fine_spacing = i_composite ? SPACING_FINE_COMPOSITE : SPACING_FINE;
  assign coarse_offset = OFFSET_W'($signed({~final_index[2], final_index[1:0]})) <<< i_spacing;

  // Fine cells between the same two samples see the same replica, so equal
  // powers come in runs, and the middle of the strongest run is taken.
  assign fine_cell = CELL_W'(((CELL_W + 1)'(decide_index) + (CELL_W + 1)'(decide_tie) + 1'b1) >> 1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fine_r         <= 1'b0;
      fine_decided_r <= 1'b0;
    end else if (i_start || (i_state == TASK_SETUP) || (i_state == TASK_RELOAD)) begin
      fine_r         <= 1'b0;
      fine_decided_r <= 1'b0;
    end else begin
      if (found) begin
        fine_r <= 1'b1;
      end
      if (o_fine_done) begin
        fine_decided_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (found) begin
      centre_r      <= coarse_offset;
      fine_bin_r    <= final_bin[BIN_W-1:0];
      first_start_r <= i_start_sample;
    end
    if (o_fine_done) begin
      fine_index_r <= fine_cell;
    end
  end

  // LOAD CELL
  assign o_fine         = fine_r;
  assign o_fine_decided = fine_decided_r;
  assign o_fine_index   = fine_index_r;
  assign o_load_index   = fine_r ? fine_cell : final_index;
  assign o_load_bin     = fine_r ? ROUND_W'(fine_bin_r) : final_bin;
  assign o_cell_spacing = fine_r ? fine_spacing : i_spacing;
  assign o_centre       = fine_r ? centre_r : '0;
  assign o_event_start  = fine_r ? first_start_r : i_start_sample;

`ifndef SYNTHESIS
  localparam offset_t CENTRE_MIN = -7'sd32;
  localparam offset_t CENTRE_MAX = 7'sd24;

  property p_fine_only_reacq;
    @(posedge i_clk) disable iff (!i_rst_n) fine_r |-> i_reacq && !o_round_done;
  endproperty
  a_fine_only_reacq :
  assert property (p_fine_only_reacq);

  property p_fine_cells_in_range;
    @(posedge i_clk) disable iff (!i_rst_n)
      found |-> (coarse_offset >= CENTRE_MIN) && (coarse_offset <= CENTRE_MAX);
  endproperty
  a_fine_cells_in_range :
  assert property (p_fine_cells_in_range);
`endif

endmodule

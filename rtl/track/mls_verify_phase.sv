// Phase propagation of a task: the target sample, the operands of each propagation and its results.
module mls_verify_phase
  import mls_pkg::*;
  import mls_verify_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  stime_t                          i_time,
    input  logic        [       15:0]       i_start_lead,
    input  logic        [       31:0]       i_update_delay,
    input  task_state_e                     i_state,
    input  logic                            i_load_busy,
    input  logic                            i_start,
    input  stime_t                          i_capture_start,
    input  stime_t                          i_dwell_end,
    input  logic                            i_round_done,
    input  logic                            i_place_launch,
    input  stime_t                          i_place_target,
    input  logic                            i_cl_stage,
    input  logic        [   BINS-1:0][31:0] i_carr_rate,
    input  logic        [  BIN_W-1:0]       i_cm_bin,
    input  logic        [ CELL_W-1:0]       i_cm_cell,
    input  logic                            i_cm_lean,
    input  logic        [ROUND_W-1:0]       i_final_bin,
    input  logic        [ CELL_W-1:0]       i_final_index,
    input  logic        [        1:0]       i_spacing,
    input  logic                            i_fine,           // fine dwell of a search
    input  offset_t                         i_centre,         // offset of the fine cells' centre
    input  logic        [       31:0]       i_code_rate,
    input  logic        [       47:0]       i_code_start,
    input  logic        [ CHIP_W-1:0]       i_code_len,
    input  logic        [       31:0]       i_est_carr_frac,
    output logic                            o_busy,
    output logic                            o_done,
    output logic        [EPOCH_W-1:0]       o_epoch,
    output code_phase_t                     o_code,
    output logic        [       31:0]       o_carr_cycles,
    output logic        [       31:0]       o_carr_frac,
    output stime_t                          o_target,
    output stime_t                          o_start_sample,
    output stime_t                          o_load_sample,
    output code_phase_t                     o_base_code,
    output logic        [       31:0]       o_base_carr
);

  logic        [        31:0] carr_rate;
  logic        [ ALIGN_W-1:0] align;
  logic        [        31:0] elapsed;
  logic signed [OFFSET_W-1:0] offset;
  logic signed [OFFSET_W-1:0] final_offset;
  logic signed [OFFSET_W-1:0] cm_offset;
  stime_t                     span;
  stime_t                     load_target;
  stime_t                     start_sample_r;
  stime_t                     load_sample_r;

  // TARGET SAMPLE
  // A round that completes the count is itself a detection, so its best cell is the load cell.
  assign load_target = i_dwell_end + stime_t'(i_update_delay);

  always_comb begin
    case (i_state)
      TASK_DWELL:    o_target = load_target;
      TASK_CL_DWELL: o_target = i_place_launch ? i_place_target : load_target;
      TASK_ALIGN:    o_target = start_sample_r;
      TASK_CL_SETUP: o_target = i_time + stime_t'(i_start_lead) + stime_t'(CL_START_LEAD);
      default:       o_target = i_time + stime_t'(i_start_lead);
    endcase
  end

  // An estimate holds the phase after its dump's last sample, so a request is
  // propagated from the sample after it.
  assign span = o_target - i_capture_start;
  assign elapsed = span[31:0];

  // OPERANDS
  // The CL stage sits a quarter composite chip from the CM cell, toward its stronger
  // neighbour, so that a signal between two CM cells loses less of its CL power.
  assign cm_offset = (OFFSET_W'($signed(
      {~i_cm_cell[2], i_cm_cell[1:0]}
  )) <<< SPACING_COMPOSITE) + (i_cm_lean ? OFFSET_W'(CL_LEAN) : -OFFSET_W'(CL_LEAN));
  assign final_offset = OFFSET_W'($signed({~i_final_index[2], i_final_index[1:0]}));

  always_comb begin
    if (i_cl_stage) begin
      carr_rate = bin_rate(i_carr_rate, i_cm_bin);
      offset    = cm_offset;
    end else if (i_state == TASK_DWELL) begin
      carr_rate = bin_rate(i_carr_rate, BIN_W'(i_final_bin));
      offset    = i_centre + (final_offset <<< i_spacing);
    end else if (i_fine) begin
      carr_rate = bin_rate(i_carr_rate, BIN_W'(i_final_bin));
      offset    = '0;
    end else begin
      carr_rate = i_carr_rate[0];
      offset    = '0;
    end
  end

  mls_verify_prop u_prop (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (i_start),
      .i_align      (i_state == TASK_WAIT_CODE),
      .i_elapsed    (elapsed),
      .i_code_rate  (i_code_rate),
      .i_carr_rate  (carr_rate),
      .i_code_start (i_code_start),
      .i_offset     (offset),
      .i_code_len   (i_code_len),
      .o_busy       (o_busy),
      .o_done       (o_done),
      .o_epoch      (o_epoch),
      .o_code       (o_code),
      .o_carr_cycles(o_carr_cycles),
      .o_carr_frac  (o_carr_frac),
      .o_align      (align)
  );

  // START SAMPLE, LOAD SAMPLE AND BASE PHASE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_sample_r <= '0;
    end else if (((i_state == TASK_WAIT_CODE) && !i_load_busy) || (i_state == TASK_CL_SETUP)) begin
      start_sample_r <= o_target;
    end else if ((i_state == TASK_PROP_START) && o_done) begin
      start_sample_r <= start_sample_r + stime_t'(align);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_sample_r <= '0;
    end else if (i_round_done) begin
      load_sample_r <= load_target;
    end
  end

  always_ff @(posedge i_clk) begin
    if (((i_state == TASK_PROP_BASE) || (i_state == TASK_CL_PROP)) && o_done) begin
      o_base_code <= o_code;
      o_base_carr <= o_carr_frac + i_est_carr_frac;
    end
  end

  assign o_start_sample = start_sample_r;
  assign o_load_sample  = load_sample_r;

  logic unused_bits;
  assign unused_bits = ^{span[63:32], i_final_bin[ROUND_W-1:BIN_W]};

`ifndef SYNTHESIS
  property p_elapsed_fits;
    @(posedge i_clk) disable iff (!i_rst_n) i_start |-> (span[63:32] == '0);
  endproperty
  a_elapsed_fits :
  assert property (p_elapsed_fits);
`endif

endmodule

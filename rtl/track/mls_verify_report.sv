// State load and event of a task, with the CL count of the load.
module mls_verify_report
  import mls_pkg::*;
  import mls_verify_pkg::*;
#(
    parameter int unsigned RANK_W = 3
) (
    input logic i_clk,
    input logic i_rst_n,

    // TASK
    input task_e                      i_kind,
    input chan_t                      i_channel,
    input logic   [        7:0]       i_id,
    input stime_t                     i_capture_start,
    input logic   [ RANK_W-1:0]       i_rank,
    input logic   [POINT_W-1:0]       i_cand_point,
    input logic                       i_unsupported,
    input logic                       i_setting_bad,
    input logic                       i_cl,
    input logic                       i_cl_stage,
    input logic   [ CHIP_W-1:0]       i_pairs,
    input logic   [       19:0]       i_cl_len,
    input logic   [       31:0]       i_code_rate,
    input logic   [   BINS-1:0][31:0] i_carr_rate,
    input logic   [EPOCH_W-1:0]       i_est_epoch,
    input logic   [       63:0]       i_est_carr,

    // LOAD PHASE
    input  logic                      i_phase_valid,     // propagation to the load sample done
    input  logic                      i_step,            // one reduction of the count per cycle
    input  stime_t                    i_load_sample,
    input  logic        [EPOCH_W-1:0] i_epoch,
    input  code_phase_t               i_code,
    input  logic        [       31:0] i_carr_cycles,
    input  logic        [       31:0] i_carr_frac,
    input  logic        [  BIN_W-1:0] i_cm_bin,
    input  logic        [EPOCH_W-1:0] i_cl_start_epoch,
    input  logic        [EPOCH_W-1:0] i_frozen_epoch,
    input  logic        [ CHIP_W-1:0] i_frozen_pair,
    input  logic        [       19:0] i_frozen_count,
    output logic                      o_step_done,
    output state_load_t               o_load,

    // OUTCOME
    input  logic                     i_aborting,
    input  logic   [            1:0] i_abort_reason,
    input  logic                     i_load_sent,
    input  logic                     i_code_fault,
    input  stime_t                   i_fault_sample,
    input  stime_t                   i_start_sample,
    input  logic   [            3:0] i_dwells,
    input  logic   [            3:0] i_detections,
    input  logic   [            3:0] i_bad_count,
    input  logic   [  DWELL_MAX-1:0] i_detect_bits,
    input  logic   [  DWELL_MAX-1:0] i_bad_bits,
    input  logic                     i_confirmed,
    input  logic   [     CELL_W-1:0] i_best_index,
    input  logic                     i_fine,          // a fine dwell gave the load
    input  logic   [     CELL_W-1:0] i_fine_index,
    input  logic   [      BIN_W-1:0] i_best_bin,
    input  logic   [CL_PERIOD_W-1:0] i_best_cand,
    input  logic   [      ACC_W-1:0] i_best_i,
    input  logic   [      ACC_W-1:0] i_best_q,
    output event_t                   o_event
);

  // LOAD COUNT
  // The CL count at the load is a count at a known period start plus the CM
  // chips to the load chip, reduced by at most a few subtractions of CL_LEN.
  logic [       22:0] load_count_r;
  logic [EPOCH_W-1:0] load_periods;
  logic [        8:0] count_periods;
  logic [       22:0] count_start;
  logic [        3:0] reduce_steps_r;

  assign load_periods = i_epoch - (i_cl_stage ? i_cl_start_epoch : i_frozen_epoch);
  assign count_periods = i_cl_stage ? 9'(i_best_cand) + 9'(load_periods) : 9'(load_periods);
  assign count_start   = 23'(count_periods) * 23'(i_pairs) + 23'(i_code.chip >> 1) +
                         (i_cl_stage ? 23'd0 : 23'(i_frozen_count) - 23'(i_frozen_pair));
  assign o_step_done = !(i_cl || i_cl_stage) || (load_count_r < 23'(i_cl_len));

  always_ff @(posedge i_clk) begin
    if (i_phase_valid) begin
      load_count_r   <= count_start;
      reduce_steps_r <= '0;
    end else if (i_step && !o_step_done) begin
      load_count_r   <= load_count_r - 23'(i_cl_len);
      reduce_steps_r <= reduce_steps_r + 1'b1;
    end
  end

  // STATE LOAD
  // The lane places both generators of an L2C channel from the chip and the
  // CL count, so the load carries no generator state.
  state_load_t             load_r;
  logic        [     63:0] load_carr;
  logic        [BIN_W-1:0] load_bin;

  assign load_carr = {i_carr_cycles, i_carr_frac} + i_est_carr;
  assign load_bin  = i_cl_stage ? i_cm_bin : i_best_bin;

  always_ff @(posedge i_clk) begin
    if (i_phase_valid) begin
      load_r.channel           <= i_channel;
      load_r.kind              <= i_kind;
      load_r.apply             <= i_load_sample;
      load_r.phase.carr_cycles <= load_carr[63:32];
      load_r.phase.carr_frac   <= load_carr[31:0];
      load_r.phase.carr_rate   <= bin_rate(i_carr_rate, load_bin);
      load_r.phase.epoch       <= i_epoch + i_est_epoch;
      load_r.phase.chip        <= i_code.chip;
      load_r.phase.code_frac   <= i_code.frac;
      load_r.phase.code_rate   <= i_code_rate;
      load_r.phase.chip_mod33  <= i_code.chip_mod33;
      load_r.phase.sec_index   <= '0;
      load_r.phase.cm_state    <= '0;
      load_r.phase.cl_state    <= '0;
    end
    if (i_step) begin
      load_r.phase.cl_count <= (i_cl || i_cl_stage) ? 20'(load_count_r) : '0;
    end
  end

  assign o_load = load_r;

  // EVENT
  event_code_e event_code;

  always_comb begin
    if (i_aborting) begin
      event_code = EV_HANDOVER_ABORT;
    end else begin
      case (i_kind)
        TASK_REACQ: event_code = EV_REACQ_DONE;
        TASK_HANDOVER:
        event_code = (i_cl_stage || i_setting_bad) ? EV_HANDOVER_DONE : EV_HANDOVER_CM;
        default: event_code = i_cl_stage ? EV_CL_DONE : EV_CONFIRM;
      endcase
    end
  end

  always_comb begin
    o_event = '0;
    o_event.code = event_code;
    o_event.channel = 8'(i_channel);
    if (i_aborting) begin
      o_event.sample  = i_capture_start;
      o_event.args[0] = 32'(i_abort_reason);
    end else begin
      o_event.id = i_id;
      o_event.flags[FLAG_CONFIRMED] = i_confirmed && (!i_cl_stage || i_load_sent);
      o_event.flags[FLAG_UNSUPPORTED] = i_unsupported;
      o_event.flags[FLAG_BAD_SETTING] = i_setting_bad;
      o_event.flags[FLAG_BIN_BELOW] = !i_cl_stage && (i_best_bin == '0);
      o_event.flags[FLAG_BIN_ABOVE] = !i_cl_stage && (i_best_bin == BIN_W'(BINS - 1));
      o_event.flags[6:4] = i_rank;
      o_event.sample = (i_unsupported || i_setting_bad) ? i_capture_start : i_start_sample;
      o_event.args[0][3:0] = i_dwells;
      o_event.args[0][7:4] = i_detections;
      o_event.args[0][11:8] = i_bad_count;
      o_event.args[0][14:12] = i_best_index;
      if (i_cl_stage) begin
        o_event.args[0][31:16] = 16'(i_best_cand);
      end else if (i_fine) begin
        o_event.args[0][31:16] = 16'(i_fine_index);
      end else begin
        o_event.args[0][31:16] = i_cand_point;
      end
      o_event.args[1][DWELL_MAX-1:0] = i_detect_bits;
      o_event.args[1][16+:DWELL_MAX] = i_bad_bits;
      o_event.args[2] = 32'(signed'(i_best_i));
      o_event.args[3] = 32'(signed'(i_best_q));

      // CODE FAULT
      if (i_code_fault) begin
        o_event.flags[FLAG_CONFIRMED] = 1'b0;
        o_event.flags[FLAG_BIN_BELOW] = 1'b0;
        o_event.flags[FLAG_BIN_ABOVE] = 1'b0;
        o_event.sample                = i_fault_sample;
        o_event.args[0][15:0]         = 16'(1) << ARG_CODE_FAULT;
        o_event.args[0][31:16]        = i_cand_point;
        o_event.args[1]               = '0;
        o_event.args[2]               = '0;
        o_event.args[3]               = '0;
      end
    end
  end

  logic unused_bits;
  assign unused_bits = ^{load_periods[EPOCH_W-1:9]};

`ifndef SYNTHESIS
  property p_load_count_near;
    @(posedge i_clk) disable iff (!i_rst_n) i_step |-> (reduce_steps_r < 4'd4);
  endproperty
  a_load_count_near :
  assert property (p_load_count_near);

  property p_load_after_frozen;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_phase_valid && i_cl && !i_cl_stage |->
        (load_periods <= EPOCH_W'(3)) && (count_start[22] == 1'b0);
  endproperty
  a_load_after_frozen :
  assert property (p_load_after_frozen);
`endif

endmodule

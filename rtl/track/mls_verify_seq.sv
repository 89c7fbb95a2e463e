// Task state machine of one correlator group, with its handover abort.
module mls_verify_seq
  import mls_pkg::*;
  import mls_verify_pkg::*;
#(
    parameter int unsigned RANK_W = 3
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_tick,

    // TASK
    input logic       i_start,
    input logic       i_abort,
    input logic       i_handover,
    input logic       i_target_free,
    input logic       i_unsupported,
    input logic       i_setting_bad,
    input logic       i_setting_bad_r,
    input logic       i_cm_like,
    input logic [3:0] i_count,

    // PROGRESS
    input logic i_load_busy,
    input logic i_prop_done,
    input logic i_prop_busy,
    input logic i_start_missed,
    input logic i_at_start,      // tick of the planned first sample
    input logic i_lfsr_ready,
    input logic i_fetched,       // code words in place, or none needed
    input logic i_round_done,
    input logic i_refine,        // a found estimate goes on to its fine dwell
    input logic i_fine_done,     // the fine dwell is decided
    input logic i_success,
    input logic i_failure,
    input logic i_confirmed,
    input logic i_cl_stage,
    input logic i_place_ready,
    input logic i_place_quiet,
    input logic i_place_busy,
    input logic i_step_done,
    input logic i_parity_bad,    // a checked code read failed its parity
    input logic i_code_fault,
    input logic i_report_take,   // the reload report the task waits for
    input logic i_report_ok,
    input logic i_load_valid,
    input logic i_load_grant,
    input logic i_event_grant,

    // STATE
    output task_state_e              o_state,
    output task_state_e              o_state_nxt,
    output logic        [RANK_W-1:0] o_rank,
    output logic                     o_aborting,
    output logic        [       1:0] o_abort_reason,
    output logic                     o_load_sent,
    output logic                     o_abort_take,
    output logic                     o_target_lost,
    output logic                     o_event_last     // the event waiting is the task's last
);

  task_state_e              state_r;
  task_state_e              state_nxt;
  logic        [RANK_W-1:0] rank_r;
  logic                     aborting_r;
  logic        [       1:0] abort_reason_r;
  logic                     load_sent_r;
  logic                     abort_take;
  logic                     target_lost;

  // ABORT
  // A stopped task drains its correlators, decision, propagation and jumps
  // before its event, so the group's next task starts clean.
  logic        [       1:0] drain_ticks_r;
  logic                     abort_held_r;  // an abort that arrived while an event waited
  logic                     drained;

  assign abort_take = (i_abort || abort_held_r) && i_handover && !aborting_r && !load_sent_r &&
                      (state_r != TASK_IDLE) && (state_r != TASK_EVENT) &&
                      (state_r != TASK_ABORT);
  assign drained = (drain_ticks_r == 2'd3) && !i_prop_busy && i_place_quiet && !i_place_busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aborting_r     <= 1'b0;
      abort_reason_r <= ABORT_PENDING;
      drain_ticks_r  <= '0;
      load_sent_r    <= 1'b0;
      abort_held_r   <= 1'b0;
    end else begin
      if (i_start || abort_take) begin
        abort_held_r <= 1'b0;
      end else if (i_abort && (state_r == TASK_EVENT)) begin
        abort_held_r <= 1'b1;
      end
      if (i_start) begin
        aborting_r  <= 1'b0;
        load_sent_r <= 1'b0;
      end else if (abort_take) begin
        aborting_r     <= 1'b1;
        abort_reason_r <= ABORT_STOPPED;
      end else if (i_handover && !aborting_r && !i_target_free &&
                   ((state_r == TASK_SETUP) || (state_r == TASK_LOAD))) begin
        aborting_r     <= 1'b1;
        abort_reason_r <= ABORT_TARGET;
      end
      if (i_load_valid && i_load_grant) begin
        load_sent_r <= 1'b1;
      end
      if (state_r != TASK_ABORT) begin
        drain_ticks_r <= '0;
      end else if (i_tick && (drain_ticks_r != 2'd3)) begin
        drain_ticks_r <= drain_ticks_r + 1'b1;
      end
    end
  end

  // SEQUENCE
  logic last_rank;
  logic cl_follows;
  logic task_over;

  assign last_rank = (4'(rank_r) + 4'd1 >= i_count);
  assign target_lost = i_handover && !i_target_free;
  assign cl_follows = i_confirmed && i_cm_like && !i_cl_stage;
  assign task_over   = aborting_r || i_code_fault ||
                       (!cl_follows && (i_confirmed || i_unsupported || i_setting_bad_r ||
                                        last_rank || i_cl_stage));

  always_comb begin
    state_nxt = state_r;
    case (state_r)
      TASK_IDLE: begin
        if (i_start) begin
          state_nxt = TASK_SETUP;
        end
      end
      TASK_SETUP: begin
        state_nxt = (i_unsupported || i_setting_bad || target_lost) ? TASK_EVENT : TASK_RATES;
      end
      TASK_RATES: begin
        state_nxt = TASK_WAIT_CODE;
      end
      TASK_WAIT_CODE: begin
        if (!i_load_busy) begin
          state_nxt = TASK_PROP_START;
        end
      end
      TASK_PROP_START: begin
        if (i_prop_done) begin
          state_nxt = TASK_ALIGN;
        end
      end
      TASK_ALIGN: begin
        state_nxt = TASK_PROP_BASE;
      end
      TASK_PROP_BASE: begin
        if (i_prop_done) begin
          state_nxt = TASK_FETCH;
        end
      end
      TASK_FETCH: begin
        if (i_start_missed) begin
          state_nxt = TASK_WAIT_CODE;
        end else if (i_fetched) begin
          state_nxt = TASK_ARM;
        end
      end
      TASK_ARM: begin
        if (i_at_start && i_lfsr_ready) begin
          state_nxt = TASK_DWELL;
        end else if (i_start_missed) begin
          state_nxt = TASK_WAIT_CODE;
        end
      end
      TASK_DWELL: begin
        if (i_fine_done) begin
          state_nxt = TASK_PROP_LOAD;
        end else if (i_round_done && i_success && i_cm_like) begin
          state_nxt = TASK_EVENT;
        end else if (i_round_done && i_success && i_refine) begin
          state_nxt = TASK_WAIT_CODE;
        end else if (i_round_done && i_success) begin
          state_nxt = TASK_PROP_LOAD;
        end else if (i_round_done && i_failure) begin
          state_nxt = TASK_EVENT;
        end
      end
      TASK_CL_ENTER: begin
        state_nxt = TASK_CL_SETUP;
      end
      TASK_CL_SETUP: begin
        state_nxt = TASK_CL_PROP;
      end
      TASK_CL_PROP: begin
        if (i_prop_done) begin
          state_nxt = TASK_CL_PLACE;
        end
      end
      TASK_CL_PLACE: begin
        if (i_place_ready) begin
          state_nxt = TASK_CL_ARM;
        end
      end
      TASK_CL_ARM: begin
        if (i_at_start) begin
          state_nxt = TASK_CL_DWELL;
        end else if (i_start_missed) begin
          state_nxt = TASK_CL_SETUP;
        end
      end
      TASK_CL_DWELL: begin
        if (i_round_done && i_success) begin
          state_nxt = TASK_PROP_LOAD;
        end else if (i_round_done && i_failure) begin
          state_nxt = TASK_EVENT;
        end
      end
      TASK_PROP_LOAD: begin
        if (i_prop_done) begin
          state_nxt = TASK_STEP;
        end
      end
      TASK_STEP: begin
        if (i_step_done) begin
          state_nxt = TASK_LOAD;
        end
      end
      TASK_LOAD: begin
        if (target_lost) begin
          state_nxt = TASK_EVENT;
        end else if (i_load_grant) begin
          state_nxt = TASK_EVENT;
        end
      end
      TASK_ABORT: begin
        if (drained) begin
          state_nxt = TASK_EVENT;
        end
      end
      TASK_RELOAD: begin
        if (i_code_fault) begin
          state_nxt = TASK_EVENT;
        end else if (i_report_take) begin
          state_nxt = i_report_ok ? TASK_WAIT_CODE : TASK_EVENT;
        end
      end
      TASK_EVENT: begin
        if (i_event_grant) begin
          if (task_over) begin
            state_nxt = TASK_IDLE;
          end else if (cl_follows) begin
            state_nxt = TASK_CL_ENTER;
          end else begin
            state_nxt = TASK_SETUP;
          end
        end
      end
      default: begin
        state_nxt = TASK_IDLE;
      end
    endcase
    if (i_parity_bad) begin
      state_nxt = TASK_RELOAD;
    end
    if (abort_take) begin
      state_nxt = TASK_ABORT;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= TASK_IDLE;
      rank_r  <= '0;
    end else begin
      state_r <= state_nxt;
      if (i_start) begin
        rank_r <= '0;
      end else if ((state_r == TASK_EVENT) && (state_nxt == TASK_SETUP)) begin
        rank_r <= rank_r + 1'b1;
      end
    end
  end

  assign o_state        = state_r;
  assign o_state_nxt    = state_nxt;
  assign o_rank         = rank_r;
  assign o_aborting     = aborting_r;
  assign o_abort_reason = abort_reason_r;
  assign o_load_sent    = load_sent_r;
  assign o_abort_take   = abort_take;
  assign o_target_lost  = target_lost;
  assign o_event_last   = (state_r == TASK_EVENT) && task_over;

  // ASSERTIONS
`ifndef SYNTHESIS
  property p_parity_in_attempt;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_parity_bad |-> (state_r == TASK_FETCH) || (state_r == TASK_ARM) || (state_r == TASK_DWELL);
  endproperty
  a_parity_in_attempt :
  assert property (p_parity_in_attempt);

  property p_no_load_after_fault;
    @(posedge i_clk) disable iff (!i_rst_n) i_code_fault |-> !i_load_valid;
  endproperty
  a_no_load_after_fault :
  assert property (p_no_load_after_fault);

  property p_reload_leads_to_retry_or_end;
    @(posedge i_clk) disable iff (!i_rst_n)
      (state_r == TASK_RELOAD) && (state_nxt != TASK_RELOAD) |->
        (state_nxt == TASK_WAIT_CODE) || (state_nxt == TASK_EVENT);
  endproperty
  a_reload_leads_to_retry_or_end :
  assert property (p_reload_leads_to_retry_or_end);
`endif

endmodule

// Places the CL generator of a CL search by a jump and follows it from period start to period start.
module mls_verify_lfsr
  import mls_pkg::*;
  import mls_verify_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_setup,           // new candidate, forget the placement
    input  logic [       19:0] i_setup_count,     // CL count at the setup position
    input  logic [ CHIP_W-1:0] i_setup_pair,
    input  logic               i_cl,              // task is a CL search in its start or dwells
    input  logic [       31:0] i_cl_taps,
    input  logic [       31:0] i_cl_init,
    input  logic [       19:0] i_cl_len,
    input  logic [ CHIP_W-1:0] i_pairs,           // CM chips per code period
    input  logic               i_goal_set,        // period start of the first dwell known
    input  logic [EPOCH_W-1:0] i_goal_epoch,
    input  logic               i_period_end,      // a dwell ends, the goal moves one period
    input  logic               i_freeze,          // last round decided
    output logic               o_jump_valid,
    output logic [       19:0] o_jump_position,
    input  logic               i_jump_accept,
    input  logic               i_jump_rsp_valid,
    input  logic [       31:0] i_jump_rsp_state,
    output logic               o_cl_at_goal,
    output logic [       31:0] o_cl_state,
    output logic [       19:0] o_cl_count,
    output logic [EPOCH_W-1:0] o_frozen_epoch,
    output logic [ CHIP_W-1:0] o_frozen_pair,
    output logic [       19:0] o_frozen_count
);

  localparam int unsigned DIVIDEND_W = 32;
  localparam int unsigned BIT_W = $clog2(DIVIDEND_W + 1);

  // GENERATOR STEP
  logic [31:0] cl_next;
  logic        unused_neg;
  logic        unused_data_neg;
  logic        unused_chip;

  logic        unused_cl_pilot_double;
  logic        unused_cl_data_double;

  mls_code_gen u_cl_gen (
      .i_frac        (32'd0),
      .i_chip_mod33  (6'd0),
      .i_tmboc_mask  (33'd0),
      .i_e1          (1'b0),
      .i_pilot_bit   (1'b0),
      .i_data_bit    (1'b0),
      .o_pilot_neg   (unused_neg),
      .o_data_neg    (unused_data_neg),
      .o_pilot_double(unused_cl_pilot_double),
      .o_data_double (unused_cl_data_double),
      .i_lfsr_state  (o_cl_state),
      .i_lfsr_taps   (i_cl_taps),
      .o_lfsr_next   (cl_next),
      .o_lfsr_chip   (unused_chip)
  );

  // GOAL
  // The goal follows the period starts of the dwells. When the last round is
  // decided the position is frozen, and the load count is formed from it.
  logic [EPOCH_W-1:0] goal_r;
  logic [       19:0] setup_count_r;
  logic [ CHIP_W-1:0] setup_pair_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      goal_r <= '0;
    end else if (i_setup) begin
      goal_r <= '0;
    end else if (i_goal_set) begin
      goal_r <= i_goal_epoch;
    end else if (i_period_end) begin
      goal_r <= goal_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_setup) begin
      setup_count_r <= i_setup_count;
      setup_pair_r  <= i_setup_pair;
    end
  end

  // PLACEMENT
  // The count at the goal is reduced modulo CL_LEN one dividend bit per cycle,
  // and the state comes from one jump. A goal that moves while a placement runs
  // (a missed start) places again once the jump in flight has been answered.
  place_state_e                  place_state_r;
  logic         [   EPOCH_W-1:0] target_epoch_r;
  logic         [          30:0] product_r;
  logic         [DIVIDEND_W-1:0] dividend_r;
  logic         [          20:0] remainder_r;
  logic         [          20:0] remainder_shift;
  logic         [     BIT_W-1:0] bits_left_r;
  logic                          again_r;  // the goal moved during the placement
  logic                          stale_r;  // the task moved on, drop the answer
  logic                          placed_r;
  logic                          place_start;
  logic                          place_apply;

  assign place_start = i_goal_set && i_cl;
  assign remainder_shift = {remainder_r[19:0], dividend_r[DIVIDEND_W-1]};
  assign place_apply = (place_state_r == PLACE_WAIT) && i_jump_rsp_valid && !stale_r && !again_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      place_state_r <= PLACE_IDLE;
      again_r       <= 1'b0;
      stale_r       <= 1'b0;
    end else begin
      case (place_state_r)
        PLACE_IDLE: begin
          if (place_start && !i_setup) begin
            place_state_r <= PLACE_PRODUCT;
          end
        end
        PLACE_PRODUCT: begin
          place_state_r <= PLACE_SUM;
        end
        PLACE_SUM: begin
          place_state_r <= PLACE_REDUCE;
        end
        PLACE_REDUCE: begin
          if (bits_left_r == BIT_W'(1)) begin
            place_state_r <= PLACE_REQUEST;
          end
        end
        PLACE_REQUEST: begin
          if (i_jump_accept) begin
            place_state_r <= PLACE_WAIT;
          end
        end
        PLACE_WAIT: begin
          if (i_jump_rsp_valid) begin
            place_state_r <= (again_r && !stale_r) ? PLACE_PRODUCT : PLACE_IDLE;
            again_r       <= 1'b0;
            stale_r       <= 1'b0;
          end
        end
        default: begin
          place_state_r <= PLACE_IDLE;
        end
      endcase

      // A request once raised is held until taken, so a new candidate only
      // marks the answer to be dropped.
      if (i_setup) begin
        again_r <= 1'b0;
        if ((place_state_r == PLACE_REQUEST) ||
            ((place_state_r == PLACE_WAIT) && !i_jump_rsp_valid)) begin
          stale_r <= 1'b1;
        end else begin
          place_state_r <= PLACE_IDLE;
          stale_r       <= 1'b0;
        end
      end else if (place_start && (place_state_r != PLACE_IDLE)) begin
        if ((place_state_r == PLACE_WAIT) && i_jump_rsp_valid) begin
          place_state_r <= PLACE_PRODUCT;
        end else begin
          again_r <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (place_start && ((place_state_r == PLACE_IDLE) ||
                        ((place_state_r == PLACE_WAIT) && i_jump_rsp_valid))) begin
      target_epoch_r <= i_goal_epoch;
    end else if ((place_state_r == PLACE_WAIT) && i_jump_rsp_valid && again_r) begin
      target_epoch_r <= goal_r;
    end
    if (place_state_r == PLACE_PRODUCT) begin
      product_r <= 31'(target_epoch_r) * 31'(i_pairs);
    end
    case (place_state_r)
      PLACE_SUM: begin
        dividend_r  <= DIVIDEND_W'(product_r) + DIVIDEND_W'(setup_count_r) -
                       DIVIDEND_W'(setup_pair_r);
        remainder_r <= '0;
        bits_left_r <= BIT_W'(DIVIDEND_W);
      end
      PLACE_REDUCE: begin
        dividend_r <= {dividend_r[DIVIDEND_W-2:0], 1'b0};
        remainder_r <= (remainder_shift >= {1'b0, i_cl_len}) ?
                       remainder_shift - {1'b0, i_cl_len} : remainder_shift;
        bits_left_r <= bits_left_r - 1'b1;
      end
      default: begin
      end
    endcase
  end

  assign o_jump_valid    = (place_state_r == PLACE_REQUEST);
  assign o_jump_position = remainder_r[19:0];

  // CL POSITION
  // After the placement the position counts periods and CM chips from the
  // start of the capture's own code period, or of the estimate's period for a
  // reacquisition, and steps once per cycle to each later period start.
  logic [       31:0] cl_state_r;
  logic [       19:0] cl_count_r;
  logic [EPOCH_W-1:0] epoch_r;
  logic [ CHIP_W-1:0] pair_r;
  logic               cl_step;

  assign o_cl_at_goal = placed_r && (epoch_r == goal_r) && (pair_r == '0);
  assign cl_step      = i_cl && placed_r && !o_cl_at_goal;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      placed_r   <= 1'b0;
      cl_state_r <= '0;
      cl_count_r <= '0;
      epoch_r    <= '0;
      pair_r     <= '0;
    end else if (i_setup || place_start) begin
      placed_r <= 1'b0;
    end else if (place_apply) begin
      placed_r   <= 1'b1;
      cl_state_r <= i_jump_rsp_state;
      cl_count_r <= remainder_r[19:0];
      epoch_r    <= target_epoch_r;
      pair_r     <= '0;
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
  assign unused_bits = ^{unused_neg, unused_data_neg, unused_chip, remainder_r[20]};

`ifndef SYNTHESIS
  property p_goal_ahead;
    @(posedge i_clk) disable iff (!i_rst_n) cl_step && (epoch_r == goal_r) |-> (pair_r != '0);
  endproperty
  a_goal_ahead :
  assert property (p_goal_ahead);

  property p_count_in_cycle;
    @(posedge i_clk) disable iff (!i_rst_n) placed_r |-> (cl_count_r < i_cl_len);
  endproperty
  a_count_in_cycle :
  assert property (p_count_in_cycle);

  property p_count_from_setup;
    @(posedge i_clk) disable iff (!i_rst_n)
      (place_state_r == PLACE_SUM) |->
        (DIVIDEND_W'(product_r) + DIVIDEND_W'(setup_count_r) >= DIVIDEND_W'(setup_pair_r));
  endproperty
  a_count_from_setup :
  assert property (p_count_from_setup);

  property p_answer_expected;
    @(posedge i_clk) disable iff (!i_rst_n) i_jump_rsp_valid |-> (place_state_r == PLACE_WAIT);
  endproperty
  a_answer_expected :
  assert property (p_answer_expected);
`endif

endmodule

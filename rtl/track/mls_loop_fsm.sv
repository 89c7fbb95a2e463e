// Channel state machine and lock tests of the loop engine.
module mls_loop_fsm
  import mls_pkg::*;
  import mls_loop_pkg::*;
#(
    parameter int unsigned CHANNELS = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    // EVALUATION OF ONE DUMP
    input  logic                      i_eval,
    input  chan_t                     i_channel,
    input  logic                      i_good,
    input  logic signed [       15:0] i_pli,
    input  logic        [       31:0] i_envelope,
    input  logic signed [       31:0] i_pll,
    input  logic        [COUNT_W-1:0] i_count,
    input  lock_cfg_t                 i_cfg,
    output chan_state_e               o_state,
    output chan_state_e               o_next_state,
    output logic        [COUNT_W-1:0] o_next_count,
    output logic                      o_post,
    output logic                      o_set_rates,
    output logic                      o_slip,
    output logic                      o_ev_track,
    output logic                      o_ev_loss,

    // COMMANDS
    input logic        i_set,
    input chan_t       i_set_channel,
    input chan_state_e i_set_state,

    output chan_state_e o_chan_state[CHANNELS]
);

  localparam int unsigned INDEX_W = (CHANNELS > 1) ? $clog2(CHANNELS) : 1;

  chan_state_e               state_r     [CHANNELS];

  logic                      pass;
  logic                      fail;
  logic        [COUNT_W-1:0] count_inc;
  logic        [COUNT_W-1:0] lock_target;
  logic        [COUNT_W-1:0] loss_target;
  logic        [       31:0] pll_abs;

  // LOCK TESTS
  always_comb begin
    o_state     = state_r[INDEX_W'(i_channel)];
    pass        = (i_pli >= i_cfg.lock_pli) && (i_envelope >= i_cfg.prompt_min);
    fail        = (i_pli < i_cfg.loss_pli) || (i_envelope < i_cfg.prompt_min);
    count_inc   = (i_count == '1) ? i_count : i_count + 1'b1;
    lock_target = (i_cfg.lock_dumps == '0) ? COUNT_W'(1) : i_cfg.lock_dumps;
    loss_target = (i_cfg.loss_dumps == '0) ? COUNT_W'(1) : i_cfg.loss_dumps;
    pll_abs     = i_pll[31] ? 32'(-i_pll) : i_pll;
  end

  // TRANSITIONS
  always_comb begin
    o_next_state = o_state;
    o_next_count = i_count;
    o_post       = 1'b0;
    o_set_rates  = 1'b0;
    o_slip       = 1'b0;
    o_ev_track   = 1'b0;
    o_ev_loss    = 1'b0;
    if (i_good) begin
      unique case (o_state)
        ST_PULL_IN: begin
          o_post      = 1'b1;
          o_set_rates = 1'b1;
          if (!pass) begin
            o_next_count = '0;
          end else if (count_inc >= lock_target) begin
            o_next_state = ST_TRACK;
            o_next_count = '0;
            o_ev_track   = 1'b1;
          end else begin
            o_next_count = count_inc;
          end
        end
        ST_TRACK: begin
          o_post = 1'b1;
          o_slip = (i_cfg.slip_thr != '0) && (pll_abs > i_cfg.slip_thr);
          if (!fail) begin
            o_next_count = '0;
            o_set_rates  = 1'b1;
          end else if (count_inc >= loss_target) begin
            o_next_state = ST_COAST;
            o_next_count = '0;
            o_ev_loss    = 1'b1;
          end else begin
            o_next_count = count_inc;
            o_set_rates  = 1'b1;
          end
        end
        default: ;
      endcase
    end
  end

  // STATE ARRAY
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < CHANNELS; c++) begin
        state_r[c] <= ST_IDLE;
      end
    end else if (i_set) begin
      state_r[INDEX_W'(i_set_channel)] <= i_set_state;
    end else if (i_eval) begin
      state_r[INDEX_W'(i_channel)] <= o_next_state;
    end
  end

  assign o_chan_state = state_r;

  // The C/N0 fields of the settings are used by the sequencer.
  logic unused;
  assign unused = ^{i_cfg.cn0_log2, i_cfg.cn0_offset};

`ifndef SYNTHESIS
  property p_one_writer;
    @(posedge i_clk) disable iff (!i_rst_n) !(i_set && i_eval);
  endproperty
  a_one_writer :
  assert property (p_one_writer);

  property p_channel_in_range;
    @(posedge i_clk) disable iff (!i_rst_n) (i_set || i_eval) |-> (32'(i_set ? i_set_channel : i_channel) < CHANNELS);
  endproperty
  a_channel_in_range :
  assert property (p_channel_in_range);

  property p_state_encoded;
    @(posedge i_clk) disable iff (!i_rst_n) i_eval |-> (o_state != 3'd7);
  endproperty
  a_state_encoded :
  assert property (p_state_encoded);
`endif

endmodule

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
    input  logic                         i_eval,
    input  chan_t                        i_channel,
    input  logic                         i_good,
    input  logic                         i_fault,             // bad band sample, whatever else
    input  logic                         i_error,             // memory fault, the dump enters ERROR
    input  logic signed  [         15:0] i_pli,
    input  logic         [         31:0] i_envelope,
    input  logic signed  [         31:0] i_pll,
    input  logic         [  COUNT_W-1:0] i_count,
    input  logic         [RECOVER_W-1:0] i_state_dumps,
    input  logic                         i_ve_above,
    input  logic                         i_vl_above,
    input  logic         [  COUNT_W-1:0] i_bump_early,
    input  logic         [  COUNT_W-1:0] i_bump_late,
    input  lock_cfg_t                    i_cfg,
    input  recover_cfg_t                 i_recover,
    output chan_state_e                  o_state,
    output chan_state_e                  o_next_state,
    output logic         [  COUNT_W-1:0] o_next_count,
    output logic         [RECOVER_W-1:0] o_next_state_dumps,
    output logic         [  COUNT_W-1:0] o_next_bump_early,
    output logic         [  COUNT_W-1:0] o_next_bump_late,
    output logic                         o_step,
    output logic signed  [          7:0] o_step_sixteenths,
    output logic                         o_post,
    output logic                         o_set_rates,
    output logic                         o_slip,
    output logic                         o_ev_track,
    output logic                         o_ev_loss,
    output logic                         o_ev_lost,
    output logic         [  COUNT_W-1:0] o_attempts,
    output logic                         o_request,

    // COMMANDS
    input logic        i_set,
    input chan_t       i_set_channel,
    input chan_state_e i_set_state,
    input logic        i_set_keep,     // reacquisition load, the open episode goes on

    output chan_state_e o_chan_state[CHANNELS]
);

  localparam int unsigned INDEX_W = (CHANNELS > 1) ? $clog2(CHANNELS) : 1;

  chan_state_e                 state_r        [CHANNELS];
  logic                        episode_r      [CHANNELS];
  logic        [  COUNT_W-1:0] attempts_r     [CHANNELS];

  logic                        pass;
  logic                        fail;
  logic                        returned;
  logic        [  COUNT_W-1:0] count_inc;
  logic        [  COUNT_W-1:0] lock_target;
  logic        [  COUNT_W-1:0] loss_target;
  logic        [  COUNT_W-1:0] return_target;
  logic        [RECOVER_W-1:0] dumps_inc;
  logic        [RECOVER_W-1:0] window_target;
  logic        [RECOVER_W-1:0] pullin_target;
  logic        [RECOVER_W-1:0] timeout_target;
  logic        [         31:0] pll_abs;
  logic                        episode;
  logic        [  COUNT_W-1:0] attempts;
  logic                        to_reacq;
  logic                        to_lost;
  logic                        next_episode;
  logic        [  COUNT_W-1:0] next_attempts;
  logic        [  COUNT_W-1:0] early_step;
  logic        [  COUNT_W-1:0] late_step;

  // LOCK TESTS AND TARGETS
  always_comb begin
    o_state        = state_r[INDEX_W'(i_channel)];
    episode        = episode_r[INDEX_W'(i_channel)];
    attempts       = attempts_r[INDEX_W'(i_channel)];
    pass           = (i_pli >= i_cfg.lock_pli) && (i_envelope >= i_cfg.prompt_min);
    fail           = (i_pli < i_cfg.loss_pli) || (i_envelope < i_cfg.prompt_min);
    returned       = (i_envelope >= i_cfg.prompt_min);
    count_inc      = (i_count == '1) ? i_count : i_count + 1'b1;
    dumps_inc      = (i_state_dumps == '1) ? i_state_dumps : i_state_dumps + 1'b1;
    lock_target    = (i_cfg.lock_dumps == '0) ? COUNT_W'(1) : i_cfg.lock_dumps;
    loss_target    = (i_cfg.loss_dumps == '0) ? COUNT_W'(1) : i_cfg.loss_dumps;
    return_target  = (i_recover.return_dumps == '0) ? COUNT_W'(1) : i_recover.return_dumps;
    window_target  = (i_recover.coast_window == '0) ? RECOVER_W'(1) : i_recover.coast_window;
    pullin_target  = (i_recover.pullin_limit == '0) ? RECOVER_W'(1) : i_recover.pullin_limit;
    timeout_target = (i_recover.reacq_timeout == '0) ? RECOVER_W'(1) : i_recover.reacq_timeout;
    pll_abs        = i_pll[31] ? 32'(-i_pll) : i_pll;
  end

  // BUMP-JUMP COUNTERS
  always_comb begin
    if (i_ve_above) begin
      early_step = (i_bump_early == '1) ? i_bump_early : i_bump_early + 1'b1;
    end else begin
      early_step = (i_bump_early == '0) ? i_bump_early : i_bump_early - 1'b1;
    end
    if (i_vl_above) begin
      late_step = (i_bump_late == '1) ? i_bump_late : i_bump_late + 1'b1;
    end else begin
      late_step = (i_bump_late == '0) ? i_bump_late : i_bump_late - 1'b1;
    end
  end

  // TRANSITIONS
  always_comb begin
    o_next_state       = o_state;
    o_next_count       = i_count;
    o_next_state_dumps = i_state_dumps;
    o_post             = 1'b0;
    o_set_rates        = 1'b0;
    o_slip             = 1'b0;
    o_ev_track         = 1'b0;
    o_ev_loss          = 1'b0;
    o_ev_lost          = 1'b0;
    o_request          = 1'b0;
    to_reacq           = 1'b0;
    to_lost            = 1'b0;
    next_episode       = episode;
    next_attempts      = attempts;
    unique case (o_state)
      ST_PULL_IN: begin
        if (i_good) begin
          o_post      = 1'b1;
          o_set_rates = 1'b1;
          if (!pass) begin
            o_next_count = '0;
          end else if (count_inc >= lock_target) begin
            o_next_state = ST_TRACK;
            o_next_count = '0;
            o_ev_track   = 1'b1;
            next_episode = 1'b0;
          end else begin
            o_next_count = count_inc;
          end
        end else if (i_fault) begin
          o_next_count = '0;
        end
        if (o_next_state == ST_PULL_IN) begin
          o_next_state_dumps = dumps_inc;
          to_reacq           = episode && (dumps_inc >= pullin_target);
          to_lost            = !episode && (dumps_inc >= pullin_target);
        end
      end
      ST_TRACK: begin
        if (i_good) begin
          o_post = 1'b1;
          o_slip = (i_cfg.slip_thr != '0) && (pll_abs > i_cfg.slip_thr);
          if (!fail) begin
            o_next_count = '0;
            o_set_rates  = 1'b1;
          end else if (count_inc >= loss_target) begin
            o_next_state  = ST_COAST;
            o_next_count  = '0;
            o_ev_loss     = 1'b1;
            next_episode  = 1'b1;
            next_attempts = '0;
          end else begin
            o_next_count = count_inc;
            o_set_rates  = 1'b1;
          end
        end else if (i_fault) begin
          // A front-end fault takes the channel through pull-in again, so that its measurements
          // stay invalid until it has locked on samples after the fault.
          o_next_state = ST_PULL_IN;
          o_next_count = '0;
          o_post       = 1'b1;
        end
      end
      ST_COAST: begin
        o_next_state_dumps = dumps_inc;
        if (i_good) begin
          o_next_count = returned ? count_inc : '0;
        end
        if (i_good && returned && (count_inc >= return_target)) begin
          o_next_state = ST_PULL_IN;
          o_next_count = '0;
          o_post       = 1'b1;
        end else begin
          to_reacq = (dumps_inc >= window_target);
        end
      end
      ST_REACQ: begin
        o_next_state_dumps = dumps_inc;
        to_reacq           = (dumps_inc >= timeout_target);
      end
      default: ;
    endcase

    // REACQUISITION ATTEMPT OR GIVING UP
    if (to_reacq) begin
      o_next_count = '0;
      o_post       = 1'b1;
      o_set_rates  = 1'b0;
      if (attempts < i_recover.reacq_attempts) begin
        o_next_state  = ST_REACQ;
        o_request     = 1'b1;
        next_attempts = attempts + 1'b1;
      end else begin
        o_next_state = ST_LOST;
        o_ev_lost    = 1'b1;
        next_episode = 1'b0;
      end
    end

    // A pull-in outside an episode that does not lock gives up without a request.
    if (to_lost) begin
      o_next_state = ST_LOST;
      o_next_count = '0;
      o_post       = 1'b1;
      o_set_rates  = 1'b0;
      o_ev_lost    = 1'b1;
    end

    if (to_reacq || (o_next_state != o_state)) begin
      o_next_state_dumps = '0;
    end
    o_attempts = episode ? attempts : '0;

    // MEMORY FAULT
    if (i_error) begin
      o_next_state       = ST_ERROR;
      o_next_count       = '0;
      o_next_state_dumps = '0;
      o_post             = 1'b1;
      o_set_rates        = 1'b0;
      o_slip             = 1'b0;
      o_ev_track         = 1'b0;
      o_ev_loss          = 1'b0;
      o_ev_lost          = 1'b0;
      o_request          = 1'b0;
      next_episode       = 1'b0;
      next_attempts      = '0;
    end

    // BUMP-JUMP
    o_next_bump_early = i_bump_early;
    o_next_bump_late  = i_bump_late;
    o_step            = 1'b0;
    o_step_sixteenths = '0;
    if (o_next_state != o_state) begin
      o_next_bump_early = '0;
      o_next_bump_late  = '0;
    end else if (i_good && (o_state == ST_TRACK) && (i_recover.bump_limit != '0)) begin
      if ((early_step >= i_recover.bump_limit) || (late_step >= i_recover.bump_limit)) begin
        o_step            = 1'b1;
        o_step_sixteenths = (early_step >= late_step) ? HALF_CHIP : -HALF_CHIP;
        o_next_bump_early = '0;
        o_next_bump_late  = '0;
      end else begin
        o_next_bump_early = early_step;
        o_next_bump_late  = late_step;
      end
    end
  end

  // STATE ARRAY
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < CHANNELS; c++) begin
        state_r[c]    <= ST_IDLE;
        episode_r[c]  <= 1'b0;
        attempts_r[c] <= '0;
      end
    end else if (i_set) begin
      state_r[INDEX_W'(i_set_channel)] <= i_set_state;
      if (!i_set_keep) begin
        episode_r[INDEX_W'(i_set_channel)]  <= 1'b0;
        attempts_r[INDEX_W'(i_set_channel)] <= '0;
      end
    end else if (i_eval) begin
      state_r[INDEX_W'(i_channel)]    <= o_next_state;
      episode_r[INDEX_W'(i_channel)]  <= next_episode;
      attempts_r[INDEX_W'(i_channel)] <= next_attempts;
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

  property p_one_outcome;
    @(posedge i_clk) disable iff (!i_rst_n) i_eval |-> $onehot0(
        {o_ev_track, o_ev_loss, o_ev_lost, o_request}
    );
  endproperty
  a_one_outcome :
  assert property (p_one_outcome);

  property p_episode_in_recovery;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_eval && episode |-> (o_state inside {ST_PULL_IN, ST_COAST, ST_REACQ});
  endproperty
  a_episode_in_recovery :
  assert property (p_episode_in_recovery);

  property p_fault_not_good;
    @(posedge i_clk) disable iff (!i_rst_n) i_eval |-> !(i_fault && i_good);
  endproperty
  a_fault_not_good :
  assert property (p_fault_not_good);

  property p_step_with_rates;
    @(posedge i_clk) disable iff (!i_rst_n) i_eval && o_step |-> (o_post && o_set_rates);
  endproperty
  a_step_with_rates :
  assert property (p_step_with_rates);

  property p_attempt_bound;
    @(posedge i_clk) disable iff (!i_rst_n) i_eval && o_request |-> (attempts < i_recover.reacq_attempts);
  endproperty
  a_attempt_bound :
  assert property (p_attempt_bound);

  // LOSS EPISODES
  // Every entry into COAST is a loss of lock and opens exactly one episode, which ends in TRACK
  // or, with its event, in LOST. The episode length is checked against its stated bound.
  property p_loss_opens_episode;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_eval && o_ev_loss |-> !episode && (o_state == ST_TRACK) && (o_next_state == ST_COAST);
  endproperty
  a_loss_opens_episode :
  assert property (p_loss_opens_episode);

  property p_coast_by_loss;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_eval && (o_next_state == ST_COAST) && (o_state != ST_COAST) |-> o_ev_loss;
  endproperty
  a_coast_by_loss :
  assert property (p_coast_by_loss);

  property p_lost_by_event;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_eval && (o_next_state == ST_LOST) && (o_state != ST_LOST)
        |-> o_ev_lost && (episode || (o_state == ST_PULL_IN));
  endproperty
  a_lost_by_event :
  assert property (p_lost_by_event);

  property p_episode_closed;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_eval && episode && !next_episode |-> o_ev_track || o_ev_lost || i_error;
  endproperty
  a_episode_closed :
  assert property (p_episode_closed);

  property p_reacq_timeout;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_eval && (o_state == ST_REACQ) && (o_next_state == ST_REACQ) |-> (o_next_state_dumps < timeout_target);
  endproperty
  a_reacq_timeout :
  assert property (p_reacq_timeout);

  property p_pullin_limit;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_eval && (o_state == ST_PULL_IN) && (o_next_state == ST_PULL_IN) |-> (o_next_state_dumps < pullin_target);
  endproperty
  a_pullin_limit :
  assert property (p_pullin_limit);

  int unsigned episode_dumps_r[CHANNELS];
  int unsigned episode_bound;

  assign episode_bound = 32'(window_target) + 32'(pullin_target)
                       + 32'(i_recover.reacq_attempts) * (32'(timeout_target) + 32'(pullin_target));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < CHANNELS; c++) begin
        episode_dumps_r[c] <= 0;
      end
    end else if (i_eval) begin
      if (o_ev_loss) begin
        episode_dumps_r[INDEX_W'(i_channel)] <= 0;
      end else if (episode) begin
        episode_dumps_r[INDEX_W'(i_channel)] <= episode_dumps_r[INDEX_W'(i_channel)] + 1;
      end
    end
  end

  property p_episode_bound;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_eval && episode |-> (episode_dumps_r[INDEX_W'(i_channel)] < episode_bound);
  endproperty
  a_episode_bound :
  assert property (p_episode_bound);
`endif

endmodule

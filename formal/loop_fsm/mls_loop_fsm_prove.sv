// Proof harness of the channel state machine: one loss event per episode, bounded recovery.
module mls_loop_fsm_prove
  import mls_pkg::*;
  import mls_loop_pkg::*;
#(
    parameter int unsigned CHANNELS = 2,
    parameter int unsigned FIELD_MAX = 3,   // largest window, limit and timeout taken
    parameter int unsigned ATTEMPTS_MAX = 2
) (
    input logic                         i_clk,
    input logic                         i_rst_n,
    input logic                         i_eval,
    input chan_t                        i_channel,
    input logic                         i_good,
    input logic                         i_fault,
    input logic                         i_error,
    input logic signed  [         15:0] i_pli,
    input logic         [         31:0] i_envelope,
    input recover_cfg_t                 i_recover,
    input logic                         i_set,
    input chan_t                        i_set_channel,
    input chan_state_e                  i_set_state,
    input logic                         i_set_keep
);

  localparam int unsigned INDEX_W = (CHANNELS > 1) ? $clog2(CHANNELS) : 1;
  localparam int unsigned EPISODE_W = 8;
  localparam lock_cfg_t LOCK_CFG = '{
      lock_pli: 16'sd100,
      loss_pli: 16'sd50,
      prompt_min: 32'd1000,
      lock_dumps: COUNT_W'(2),
      loss_dumps: COUNT_W'(2),
      cn0_log2: '0,
      cn0_offset: '0,
      slip_thr: '0
  };

  // STATE MACHINE
  // The lock and dump counters live in the loop engine's state RAM, so the harness keeps them.
  chan_state_e                 state;
  chan_state_e                 next_state;
  logic        [  COUNT_W-1:0] next_count;
  logic        [RECOVER_W-1:0] next_state_dumps;
  logic        [  COUNT_W-1:0] next_bump_early;
  logic        [  COUNT_W-1:0] next_bump_late;
  logic                        step;
  logic signed [          7:0] step_sixteenths;
  logic                        post;
  logic                        set_rates;
  logic                        slip;
  logic                        ev_track;
  logic                        ev_loss;
  logic                        ev_lost;
  logic        [  COUNT_W-1:0] attempts;
  logic                        request;
  chan_state_e                 chan_state            [CHANNELS];
  logic        [  COUNT_W-1:0] count_r               [CHANNELS];
  logic        [RECOVER_W-1:0] state_dumps_r         [CHANNELS];
  logic        [  INDEX_W-1:0] index;
  logic        [  INDEX_W-1:0] set_index;

  assign index     = INDEX_W'(i_channel);
  assign set_index = INDEX_W'(i_set_channel);

  mls_loop_fsm #(
      .CHANNELS(CHANNELS)
  ) u_dut (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_eval            (i_eval),
      .i_channel         (i_channel),
      .i_good            (i_good),
      .i_fault           (i_fault),
      .i_error           (i_error),
      .i_pli             (i_pli),
      .i_envelope        (i_envelope),
      .i_pll             ('0),
      .i_count           (count_r[index]),
      .i_state_dumps     (state_dumps_r[index]),
      .i_ve_above        (1'b0),
      .i_vl_above        (1'b0),
      .i_bump_early      ('0),
      .i_bump_late       ('0),
      .i_cfg             (LOCK_CFG),
      .i_recover         (i_recover),
      .o_state           (state),
      .o_next_state      (next_state),
      .o_next_count      (next_count),
      .o_next_state_dumps(next_state_dumps),
      .o_next_bump_early (next_bump_early),
      .o_next_bump_late  (next_bump_late),
      .o_step            (step),
      .o_step_sixteenths (step_sixteenths),
      .o_post            (post),
      .o_set_rates       (set_rates),
      .o_slip            (slip),
      .o_ev_track        (ev_track),
      .o_ev_loss         (ev_loss),
      .o_ev_lost         (ev_lost),
      .o_attempts        (attempts),
      .o_request         (request),
      .i_set             (i_set),
      .i_set_channel     (i_set_channel),
      .i_set_state       (i_set_state),
      .i_set_keep        (i_set_keep),
      .o_chan_state      (chan_state)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < int'(CHANNELS); c++) begin
        count_r[c]       <= '0;
        state_dumps_r[c] <= '0;
      end
    end else if (i_set) begin
      count_r[set_index]       <= '0;
      state_dumps_r[set_index] <= '0;
    end else if (i_eval) begin
      count_r[index]       <= next_count;
      state_dumps_r[index] <= next_state_dumps;
    end
  end

  // SETTINGS HELD
  recover_cfg_t recover_r;

  always_ff @(posedge i_clk) begin
    recover_r <= i_recover;
  end

  // EPISODES
  // An episode opens on the loss event and closes on EV_TRACK, EV_LOST, a memory fault or a
  // state load that does not keep it. Kept dumps are counted from the one after the loss.
  logic [RECOVER_W-1:0] window_target;
  logic [RECOVER_W-1:0] pullin_target;
  logic [RECOVER_W-1:0] timeout_target;
  logic [EPISODE_W-1:0] episode_bound;
  logic                 open_r          [CHANNELS];
  logic [EPISODE_W-1:0] episode_dumps_r [CHANNELS];
  logic [EPISODE_W-1:0] wait_dumps_r    [CHANNELS];  // kept dumps of the current REACQ wait
  logic                 closing;
  logic                 loss_entry;
  logic                 open;
  logic [EPISODE_W-1:0] episode_dumps;
  logic [EPISODE_W-1:0] wait_dumps;
  chan_state_e          set_state_now;

  assign window_target  = (i_recover.coast_window == '0) ? RECOVER_W'(1) : i_recover.coast_window;
  assign pullin_target  = (i_recover.pullin_limit == '0) ? RECOVER_W'(1) : i_recover.pullin_limit;
  assign timeout_target = (i_recover.reacq_timeout == '0) ? RECOVER_W'(1) : i_recover.reacq_timeout;
  assign episode_bound  = EPISODE_W'(window_target) + EPISODE_W'(pullin_target)
                        + EPISODE_W'(i_recover.reacq_attempts) * (EPISODE_W'(timeout_target) + EPISODE_W'(pullin_target));
  assign closing        = ev_track || ev_lost || i_error;
  assign loss_entry     = (state == ST_TRACK) && (next_state == ST_COAST);
  assign open           = open_r[index];
  assign episode_dumps  = episode_dumps_r[index];
  assign wait_dumps     = wait_dumps_r[index];
  assign set_state_now  = chan_state[set_index];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < int'(CHANNELS); c++) begin
        open_r[c]          <= 1'b0;
        episode_dumps_r[c] <= '0;
        wait_dumps_r[c]    <= '0;
      end
    end else if (i_set) begin
      wait_dumps_r[set_index] <= '0;
      if (!i_set_keep) begin
        open_r[set_index] <= 1'b0;
      end
    end else if (i_eval) begin
      if (ev_loss) begin
        open_r[index]          <= 1'b1;
        episode_dumps_r[index] <= '0;
      end else if (open_r[index] && closing) begin
        open_r[index] <= 1'b0;
      end else if (open_r[index] && (episode_dumps_r[index] != '1)) begin
        episode_dumps_r[index] <= episode_dumps_r[index] + 1'b1;
      end

      if ((next_state != ST_REACQ) || (state != ST_REACQ) || request) begin
        wait_dumps_r[index] <= '0;
      end else if (wait_dumps_r[index] != '1) begin
        wait_dumps_r[index] <= wait_dumps_r[index] + 1'b1;
      end
    end
  end

  // PROPERTIES
`ifdef FORMAL
  // verilator lint_off PROCASSINIT
  logic started_r = 1'b0;
  // verilator lint_on PROCASSINIT

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  m_reset_first :
  assume property (@(posedge i_clk) started_r || !i_rst_n);
  m_settings_held :
  assume property (@(posedge i_clk) !started_r || !i_rst_n || i_recover == recover_r);
  m_settings_small :
  assume property (@(posedge i_clk) 32'(i_recover.coast_window) <= FIELD_MAX && 32'(i_recover.return_dumps) <= FIELD_MAX && 32'(i_recover.pullin_limit) <= FIELD_MAX && 32'(i_recover.reacq_timeout) <= FIELD_MAX && 32'(i_recover.reacq_attempts) <= ATTEMPTS_MAX && i_recover.bump_limit == '0);
  m_one_writer :
  assume property (@(posedge i_clk) !(i_set && i_eval));
  m_channels :
  assume property (@(posedge i_clk) 32'(i_channel) < CHANNELS && 32'(i_set_channel) < CHANNELS);
  m_fault_not_good :
  assume property (@(posedge i_clk) !(i_fault && i_good));
  m_set_states :
  assume property (@(posedge i_clk) i_set_state inside {ST_IDLE, ST_PULL_IN, ST_ERROR});
  m_keep_answers_reacq :
  assume property (@(posedge i_clk) !i_set || !i_set_keep || (i_set_state == ST_PULL_IN && set_state_now == ST_REACQ));

  a_loss_event :
  assert property (@(posedge i_clk) !started_r || !i_rst_n || !i_eval || ev_loss == loss_entry);
  a_loss_once :
  assert property (@(posedge i_clk) !started_r || !i_rst_n || !i_eval || !ev_loss || !open);
  // outside an episode only the pull-in limit ends in LOST
  a_lost_ends_episode :
  assert property (@(posedge i_clk) !started_r || !i_rst_n || !i_eval || !ev_lost || open || state == ST_PULL_IN);
  a_open_in_recovery :
  assert property (@(posedge i_clk) !started_r || !i_rst_n || !open || state inside {ST_PULL_IN, ST_COAST, ST_REACQ});
  a_recovery_in_episode :
  assert property (@(posedge i_clk) !started_r || !i_rst_n || open || !(state inside {ST_COAST, ST_REACQ}));
  a_episode_bound :
  assert property (@(posedge i_clk) !started_r || !i_rst_n || !i_eval || !open || episode_dumps < episode_bound);
  a_reacq_wait :
  assert property (@(posedge i_clk) !started_r || !i_rst_n || !i_eval || state != ST_REACQ || 32'(wait_dumps) < 32'(timeout_target));

  c_lost_after_reacq :
  cover property (@(posedge i_clk) started_r && i_rst_n && i_eval && ev_lost && attempts == COUNT_W'(1));
  c_track_after_reacq :
  cover property (@(posedge i_clk) started_r && i_rst_n && i_eval && ev_track && open && attempts == COUNT_W'(1));
`else
  a_loss_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_eval |-> ev_loss == loss_entry);
  a_loss_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_eval && ev_loss |-> !open);
  a_lost_ends_episode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_eval && ev_lost |-> open || state == ST_PULL_IN);
  a_open_in_recovery :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    open |-> state inside {ST_PULL_IN, ST_COAST, ST_REACQ});
  a_recovery_in_episode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state inside {ST_COAST, ST_REACQ} |-> open);
  a_episode_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_eval && open |-> episode_dumps < episode_bound);
  a_reacq_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_eval && state == ST_REACQ |-> 32'(wait_dumps) < 32'(timeout_target));
`endif

endmodule

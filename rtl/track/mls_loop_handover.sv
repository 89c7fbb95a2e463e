// Handover requests and aborts of the loop engine for L2C channels paired with L1C channels.
module mls_loop_handover
  import mls_pkg::*;
  import mls_loop_pkg::*;
#(
    parameter int unsigned CHANNELS = 32
) (
    input logic        i_clk,
    input logic        i_rst_n,
    input chan_cfg_t   i_chan_cfg  [CHANNELS],
    input chan_state_e i_chan_state[CHANNELS],

    // DUMP OF THE PAIRED L1C CHANNEL
    input logic        i_commit,
    input logic        i_ev_track,
    input chan_t       i_dump_channel,
    input signal_e     i_dump_signal,   // in the set of the dump
    input stime_t      i_dump_sample,
    input chan_phase_t i_dump_phase,
    input chan_state_e i_state,         // before the dump
    input chan_state_e i_next_state,

    // STATE SET BY A COMMAND, LOAD OR ERROR
    input logic  i_set,
    input chan_t i_set_channel,

    // END OF A HANDOVER TASK
    input logic                          i_end_valid,
    input handover_end_t                 i_end,
    input logic          [RECOVER_W-1:0] i_retry_interval,
    input logic                          i_rerun_valid,
    input chan_t                         i_rerun_channel,

    // TARGET RESETS
    input logic  i_clear,
    input chan_t i_clear_channel,

    output logic      o_req_valid,
    output estimate_t o_req,
    output logic      o_abort_valid,
    output chan_t     o_abort_channel,
    output logic      o_pending,
    output logic      o_mark         [CHANNELS]
);

  localparam int unsigned INDEX_W = (CHANNELS > 1) ? $clog2(CHANNELS) : 1;

  // TRACK ENTRY AND EXIT OF THE PAIRED CHANNEL
  logic      paired_l1c;
  logic      track;
  logic      stay;  // the dump leaves its channel in TRACK
  estimate_t track_estimate;
  logic      leave;
  chan_t     leave_channel;

  always_comb begin
    paired_l1c = (i_dump_signal == SIG_L1C);
    track = i_commit && i_ev_track && paired_l1c;
    stay = i_commit && (i_next_state == ST_TRACK);
    track_estimate.channel = i_dump_channel;
    track_estimate.sample = i_dump_sample + 1'b1;
    track_estimate.phase = i_dump_phase;
    if (i_set) begin
      leave         = (i_chan_state[INDEX_W'(i_set_channel)] == ST_TRACK);
      leave_channel = i_set_channel;
    end else begin
      leave         = i_commit && (i_state == ST_TRACK) && (i_next_state != ST_TRACK);
      leave_channel = i_dump_channel;
    end
  end

  // TARGETS OF THE DUMP'S CHANNEL
  logic  [ CHANNELS-1:0]                targets;
  logic  [ CHANNELS-1:0]                free;
  logic  [ CHANNELS-1:0]                paired_marks;
  logic  [ CHANNELS-1:0]                paired_waits;
  logic  [ CHANNELS-1:0]                due;
  logic  [ CHANNELS-1:0]                mark_r;
  logic  [ CHANNELS-1:0]                flight_r;
  logic  [ CHANNELS-1:0]                wait_r;
  logic  [ CHANNELS-1:0][RECOVER_W-1:0] wait_count_r;
  logic  [ CHANNELS-1:0][RECOVER_W-1:0] wait_count_inc;
  chan_t                                pair_r         [CHANNELS];
  logic  [RECOVER_W-1:0]                retry_target;

  always_comb begin
    retry_target = (i_retry_interval == '0) ? RECOVER_W'(1) : i_retry_interval;
    for (int c = 0; c < CHANNELS; c++) begin
      free[c] = (i_chan_state[c] == ST_IDLE) || (i_chan_state[c] == ST_LOST);
      targets[c] = (i_chan_cfg[c].signal_type == SIG_L2C) && i_chan_cfg[c].auto_handover
                && (i_chan_cfg[c].pair == track_estimate.channel)
                && (32'(track_estimate.channel) != c)
                && free[c] && !flight_r[c];
      paired_marks[c] = mark_r[c] && (pair_r[c] == leave_channel);
      paired_waits[c] = wait_r[c] && (pair_r[c] == leave_channel);
      wait_count_inc[c] = wait_count_r[c] + 1'b1;
      due[c] = stay && paired_l1c && wait_r[c] && (pair_r[c] == track_estimate.channel)
            && (wait_count_inc[c] >= retry_target);
    end
  end

  // REQUEST AND ABORT VECTORS
  logic      [CHANNELS-1:0] request_r;
  logic      [CHANNELS-1:0] abort_r;
  logic      [CHANNELS-1:0] request_now;
  logic      [CHANNELS-1:0] abort_now;
  logic      [CHANNELS-1:0] request_grant;
  logic      [CHANNELS-1:0] abort_grant;
  logic      [ INDEX_W-1:0] request_pick;
  logic      [ INDEX_W-1:0] abort_pick;
  estimate_t                estimate_r;
  estimate_t                estimate_now;
  logic                     leave_pair;

  always_comb begin
    estimate_now = (track || (due != '0)) ? track_estimate : estimate_r;
    leave_pair   = leave && (estimate_now.channel == leave_channel);
    request_now  = request_r | (track ? targets : '0) | (due & free & ~flight_r);
    if (leave_pair) begin
      request_now = '0;
    end
    if (i_clear) begin
      request_now[INDEX_W'(i_clear_channel)] = 1'b0;
    end
    abort_now = abort_r | (leave ? paired_marks : '0);
    request_pick = '0;
    abort_pick = '0;
    for (int c = CHANNELS - 1; c >= 0; c--) begin
      if (request_now[c]) begin
        request_pick = INDEX_W'(c);
      end
      if (abort_now[c]) begin
        abort_pick = INDEX_W'(c);
      end
    end
    request_grant = '0;
    abort_grant   = '0;
    if (request_now != '0) begin
      request_grant[request_pick] = 1'b1;
    end
    if (abort_now != '0) begin
      abort_grant[abort_pick] = 1'b1;
    end
  end

  // MARKS, TASKS IN FLIGHT AND RETRY WAITS
  logic [CHANNELS-1:0] ended;
  logic [CHANNELS-1:0] failed;
  logic [CHANNELS-1:0] cleared;

  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      ended[c]   = i_end_valid && (32'(i_end.target) == c);
      failed[c]  = ended[c] && !i_end.loaded;
      cleared[c] = i_clear && (32'(i_clear_channel) == c);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      request_r    <= '0;
      abort_r      <= '0;
      mark_r       <= '0;
      flight_r     <= '0;
      wait_r       <= '0;
      wait_count_r <= '0;
      for (int c = 0; c < CHANNELS; c++) begin
        pair_r[c] <= '0;
      end
    end else begin
      request_r <= request_now & ~request_grant;
      abort_r   <= abort_now & ~abort_grant;
      for (int c = 0; c < CHANNELS; c++) begin
        if (ended[c]) begin
          flight_r[c] <= 1'b0;
        end

        // A re-run of a refused handover load is a task in flight of its own.
        if (i_rerun_valid && (32'(i_rerun_channel) == c) && mark_r[c]) begin
          flight_r[c] <= 1'b1;
        end
        if (failed[c]) begin
          mark_r[c] <= 1'b0;
          if ((i_chan_state[INDEX_W'(pair_r[c])] == ST_TRACK) && free[c]) begin
            wait_r[c]       <= 1'b1;
            wait_count_r[c] <= '0;
          end
        end else if (wait_r[c] && stay && (pair_r[c] == track_estimate.channel)) begin
          wait_count_r[c] <= wait_count_inc[c];
          if (due[c]) begin
            wait_r[c] <= 1'b0;
          end
        end
        if (request_grant[c]) begin
          mark_r[c]   <= 1'b1;
          flight_r[c] <= 1'b1;
          wait_r[c]   <= 1'b0;
          pair_r[c]   <= estimate_now.channel;
        end
        if ((leave && paired_marks[c]) || cleared[c]) begin
          mark_r[c] <= 1'b0;
        end
        if ((leave && paired_waits[c]) || cleared[c]) begin
          wait_r[c] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (track || (due != '0)) begin
      estimate_r <= track_estimate;
    end
  end

  // OUTPUTS
  logic      req_valid_r;
  estimate_t req_r;
  logic      abort_valid_r;
  chan_t     abort_channel_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r   <= 1'b0;
      abort_valid_r <= 1'b0;
    end else begin
      req_valid_r   <= (request_now != '0);
      abort_valid_r <= (abort_now != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (request_now != '0) begin
      req_r         <= estimate_now;
      req_r.channel <= chan_t'(request_pick);
    end
    if (abort_now != '0) begin
      abort_channel_r <= chan_t'(abort_pick);
    end
  end

  assign o_req_valid     = req_valid_r;
  assign o_req           = req_r;
  assign o_abort_valid   = abort_valid_r;
  assign o_abort_channel = abort_channel_r;
  assign o_pending       = (request_r != '0);

  for (genvar c = 0; c < CHANNELS; c++) begin : g_mark
    assign o_mark[c] = mark_r[c];
  end

`ifndef SYNTHESIS
  property p_one_source;
    @(posedge i_clk) disable iff (!i_rst_n) !(track && leave);
  endproperty
  a_one_source :
  assert property (p_one_source);

  property p_track_drained;
    @(posedge i_clk) disable iff (!i_rst_n) (track || (due != '0)) |-> (request_r == '0);
  endproperty
  a_track_drained :
  assert property (p_track_drained);

  // A target has at most one handover in flight, and a retry waits only while none is.
  property p_one_in_flight;
    @(posedge i_clk) disable iff (!i_rst_n) ((request_grant & flight_r) == '0);
  endproperty
  a_one_in_flight :
  assert property (p_one_in_flight);

  property p_wait_not_in_flight;
    @(posedge i_clk) disable iff (!i_rst_n) ((wait_r & flight_r) == '0);
  endproperty
  a_wait_not_in_flight :
  assert property (p_wait_not_in_flight);

`endif

endmodule

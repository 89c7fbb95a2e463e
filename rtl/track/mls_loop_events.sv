// Event sources of the loop engine, their one-per-cycle arbiter and the rerun requests.
module mls_loop_events
  import mls_pkg::*;
  import mls_loop_pkg::*;
#(
    parameter int unsigned LANE_CHANNELS = 16
) (
    input logic   i_clk,
    input logic   i_rst_n,
    input stime_t i_time,

    // DUMP PROGRAM
    input logic                i_commit,
    input logic                i_ev_track,
    input logic                i_ev_loss,
    input logic                i_ev_lost,
    input logic         [ 7:0] i_attempts,
    input logic                i_slip,
    input chan_t               i_channel,
    input stime_t              i_sample,
    input logic         [15:0] i_cn0,
    input logic signed  [15:0] i_pli,
    input logic         [31:0] i_envelope,
    input logic signed  [31:0] i_pll,
    input logic                i_ev_sync,
    input sync_result_t        i_sync,
    input logic                i_parity,

    // ERROR ENTRIES
    input  logic          i_error,
    input  chan_t         i_error_channel,
    input  stime_t        i_error_sample,
    input  logic   [31:0] i_error_cause,
    output logic          o_error_free,

    // LATE REPORTS
    input logic              i_upd_late    [LANES],
    input logic              i_load_refused[LANES],
    input logic [SLOT_W-1:0] i_late_slot   [LANES],

    // STATE LOADS
    input logic  i_load,
    input chan_t i_load_channel,
    input logic  i_load_verify,

    output logic          o_event_valid,
    output event_t        o_event,
    output logic   [31:0] o_drops,

    // RERUNS
    output logic         o_rerun_valid,
    output chan_t        o_rerun_channel,
    output logic  [31:0] o_reruns
);

  localparam int unsigned CHANNELS = LANES * LANE_CHANNELS;
  localparam int unsigned INDEX_W = (CHANNELS > 1) ? $clog2(CHANNELS) : 1;

  localparam int unsigned EVENT_SOURCES = 7;

  typedef enum logic [2:0] {
    EV_SRC_LOCK   = 3'd0,
    EV_SRC_SLIP   = 3'd1,
    EV_SRC_SYNC   = 3'd2,
    EV_SRC_PARITY = 3'd3,
    EV_SRC_ERROR  = 3'd4,
    EV_SRC_LANE0  = 3'd5,
    EV_SRC_LANE1  = 3'd6
  } event_source_e;

  logic                       src_valid_r   [EVENT_SOURCES];
  event_t                     src_event_r   [EVENT_SOURCES];
  logic   [EVENT_SOURCES-1:0] grant;
  logic                       event_valid_r;
  event_t                     event_r;
  event_t                     lock_event;
  event_t                     slip_event;
  event_t                     sync_event;
  event_t                     parity_event;
  event_t                     error_event;
  logic   [              1:0] late_drop;

  always_comb begin
    grant = '0;
    for (int src = 0; src < EVENT_SOURCES; src++) begin
      if (src_valid_r[src] && (grant == '0)) begin
        grant[src] = 1'b1;
      end
    end

    lock_event         = '0;
    lock_event.channel = 8'(i_channel);
    lock_event.sample  = i_sample;
    if (i_ev_track) begin
      lock_event.code    = EV_TRACK;
      lock_event.args[0] = 32'(i_cn0);
      lock_event.args[1] = 32'($signed(i_pli));
    end else if (i_ev_lost) begin
      lock_event.code    = EV_LOST;
      lock_event.args[0] = 32'(i_attempts);
      lock_event.args[1] = i_envelope;
    end else begin
      lock_event.code    = EV_LOSS_OF_LOCK;
      lock_event.args[0] = 32'($signed(i_pli));
      lock_event.args[1] = i_envelope;
    end

    slip_event          = '0;
    slip_event.code     = EV_CYCLE_SLIP;
    slip_event.channel  = 8'(i_channel);
    slip_event.sample   = i_sample;
    slip_event.args[0]  = i_pll;

    sync_event          = '0;
    sync_event.code     = EV_SYNC;
    sync_event.channel  = 8'(i_channel);
    sync_event.sample   = i_sample;
    sync_event.args[0]  = 32'(i_sync.offset);
    sync_event.args[1]  = 32'(i_sync.invert);
    sync_event.args[2]  = 32'(i_sync.shift);
    sync_event.args[3]  = 32'(i_sync.mismatches);

    parity_event         = '0;
    parity_event.code    = EV_PARITY;
    parity_event.channel = 8'(i_channel);
    parity_event.sample  = i_sample;

    error_event         = '0;
    error_event.code    = EV_CHAN_ERROR;
    error_event.channel = 8'(i_error_channel);
    error_event.sample  = i_error_sample;
    error_event.args[0] = i_error_cause;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int src = 0; src < EVENT_SOURCES; src++) begin
        src_valid_r[src] <= 1'b0;
      end
      event_valid_r <= 1'b0;
    end else begin
      event_valid_r <= (grant != '0);
      for (int src = 0; src < EVENT_SOURCES; src++) begin
        if (grant[src]) begin
          src_valid_r[src] <= 1'b0;
        end
      end
      if (i_commit && (i_ev_track || i_ev_loss || i_ev_lost)) begin
        src_valid_r[EV_SRC_LOCK] <= 1'b1;
      end
      if (i_commit && i_slip) begin
        src_valid_r[EV_SRC_SLIP] <= 1'b1;
      end
      if (i_commit && i_ev_sync) begin
        src_valid_r[EV_SRC_SYNC] <= 1'b1;
      end
      if (i_commit && i_parity) begin
        src_valid_r[EV_SRC_PARITY] <= 1'b1;
      end
      if (i_error) begin
        src_valid_r[EV_SRC_ERROR] <= 1'b1;
      end
      for (int lane = 0; lane < LANES; lane++) begin
        if ((i_upd_late[lane] || i_load_refused[lane]) && !late_drop[lane]) begin
          src_valid_r[32'(EV_SRC_LANE0)+lane] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_commit) begin
      src_event_r[EV_SRC_LOCK] <= lock_event;
      src_event_r[EV_SRC_SLIP] <= slip_event;
      src_event_r[EV_SRC_SYNC] <= sync_event;
      src_event_r[EV_SRC_PARITY] <= parity_event;
    end
    if (i_error) begin
      src_event_r[EV_SRC_ERROR] <= error_event;
    end
    for (int lane = 0; lane < LANES; lane++) begin
      if ((i_upd_late[lane] || i_load_refused[lane]) && !late_drop[lane]) begin
        src_event_r[32'(EV_SRC_LANE0)+lane] <= '0;
        src_event_r[32'(EV_SRC_LANE0)+lane].code    <= i_load_refused[lane] ? EV_LOAD_LATE : EV_UPDATE_LATE;
        src_event_r[32'(EV_SRC_LANE0)+lane].channel <= 8'(lane * LANE_CHANNELS) + 8'(i_late_slot[lane]);
        src_event_r[32'(EV_SRC_LANE0)+lane].sample <= i_time;
        src_event_r[32'(EV_SRC_LANE0)+lane].args[0] <= 32'(lane);
        src_event_r[32'(EV_SRC_LANE0)+lane].args[1] <= 32'(i_late_slot[lane]);
      end
    end
    for (int src = 0; src < EVENT_SOURCES; src++) begin
      if (grant[src]) begin
        event_r <= src_event_r[src];
      end
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_late
    assign late_drop[lane] = src_valid_r[EV_SRC_LANE0+lane] && !grant[EV_SRC_LANE0+lane];
  end

  assign o_event_valid = event_valid_r;
  assign o_event       = event_r;
  assign o_error_free  = !src_valid_r[EV_SRC_ERROR];

  // LOST REPORTS
  logic [31:0] lost_reports[LANES];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lost
    always_comb begin
      if (late_drop[lane]) begin
        lost_reports[lane] = 32'(i_upd_late[lane]) + 32'(i_load_refused[lane]);
      end else begin
        lost_reports[lane] = 32'(i_upd_late[lane] && i_load_refused[lane]);
      end
    end
  end

  // DROP COUNTER
  logic [31:0] drops_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drops_r <= '0;
    end else begin
      drops_r <= drops_r + lost_reports[0] + lost_reports[1];
    end
  end

  assign o_drops = drops_r;

  // LOAD ORIGIN
  // Set while the channel's last posted state load came from the verification unit, so a
  // refusal of it is sent back for a rerun. A host start or stop clears it.
  logic [CHANNELS-1:0] verify_load_r;
  logic [CHANNELS-1:0] refused;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      verify_load_r <= '0;
    end else if (i_load) begin
      verify_load_r[INDEX_W'(i_load_channel)] <= i_load_verify;
    end
  end

  always_comb begin
    refused = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (i_load_refused[lane]) begin
        refused[lane*LANE_CHANNELS+32'(i_late_slot[lane])] = 1'b1;
      end
    end
  end

  // RERUN FLAGS
  logic [CHANNELS-1:0] rerun_r;
  logic [ INDEX_W-1:0] last_r;
  logic [CHANNELS-1:0] above;
  logic [CHANNELS-1:0] rerun_above;
  logic [CHANNELS-1:0] rerun_grant;
  logic [ INDEX_W-1:0] rerun_pick;
  logic                rerun_any;

  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      above[c] = (c > 32'(last_r));
    end
    rerun_above = rerun_r & above;
    rerun_any   = (rerun_r != '0);
    rerun_pick  = '0;
    for (int c = CHANNELS - 1; c >= 0; c--) begin
      if (rerun_r[c]) begin
        rerun_pick = INDEX_W'(c);
      end
    end
    for (int c = CHANNELS - 1; c >= 0; c--) begin
      if (rerun_above[c]) begin
        rerun_pick = INDEX_W'(c);
      end
    end
    rerun_grant = '0;
    if (rerun_any) begin
      rerun_grant[rerun_pick] = 1'b1;
    end
  end

  logic         rerun_valid_r;
  chan_t        rerun_channel_r;
  logic  [31:0] reruns_r;

  // A refusal in the cycle its channel is granted sets the flag again, to avoid losing it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rerun_r         <= '0;
      last_r          <= INDEX_W'(CHANNELS - 1);
      rerun_valid_r   <= 1'b0;
      rerun_channel_r <= '0;
      reruns_r        <= '0;
    end else begin
      rerun_r       <= (rerun_r & ~rerun_grant) | (refused & verify_load_r);
      rerun_valid_r <= rerun_any;
      if (rerun_any) begin
        last_r          <= rerun_pick;
        rerun_channel_r <= chan_t'(rerun_pick);
        reruns_r        <= reruns_r + 1'b1;
      end
    end
  end

  assign o_rerun_valid   = rerun_valid_r;
  assign o_rerun_channel = rerun_channel_r;
  assign o_reruns        = reruns_r;

`ifndef SYNTHESIS
  property p_one_lock_event;
    @(posedge i_clk) disable iff (!i_rst_n) i_commit |-> $onehot0(
        {i_ev_track, i_ev_loss, i_ev_lost}
    );
  endproperty
  a_one_lock_event :
  assert property (p_one_lock_event);

  property p_program_events_drained;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_commit |-> !src_valid_r[EV_SRC_LOCK] && !src_valid_r[EV_SRC_SLIP] && !src_valid_r[EV_SRC_SYNC]
                   && !src_valid_r[EV_SRC_PARITY];
  endproperty
  a_program_events_drained :
  assert property (p_program_events_drained);

  property p_error_free;
    @(posedge i_clk) disable iff (!i_rst_n) i_error |-> !src_valid_r[EV_SRC_ERROR];
  endproperty
  a_error_free :
  assert property (p_error_free);

  // A dump's lock event leaves in the second cycle after its commit, so none is lost or doubled.
  logic lock_commit_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lock_commit_r <= 1'b0;
    end else begin
      lock_commit_r <= i_commit && (i_ev_track || i_ev_loss || i_ev_lost);
    end
  end

  property p_lock_event_out;
    @(posedge i_clk) disable iff (!i_rst_n)
      lock_commit_r |=> o_event_valid && ((o_event.code == EV_TRACK) || (o_event.code == EV_LOSS_OF_LOCK)
                                          || (o_event.code == EV_LOST));
  endproperty
  a_lock_event_out :
  assert property (p_lock_event_out);

  property p_late_slot;
    @(posedge i_clk) disable iff (!i_rst_n)
      (i_load_refused[0] |-> (32'(i_late_slot[0]) < LANE_CHANNELS))
      and (i_load_refused[1] |-> (32'(i_late_slot[1]) < LANE_CHANNELS));
  endproperty
  a_late_slot :
  assert property (p_late_slot);

  property p_load_channel;
    @(posedge i_clk) disable iff (!i_rst_n) i_load |-> (32'(i_load_channel) < CHANNELS);
  endproperty
  a_load_channel :
  assert property (p_load_channel);

  property p_rerun_granted_flag;
    @(posedge i_clk) disable iff (!i_rst_n) rerun_any |-> rerun_r[rerun_pick];
  endproperty
  a_rerun_granted_flag :
  assert property (p_rerun_granted_flag);

  property p_rerun_served;
    @(posedge i_clk) disable iff (!i_rst_n) rerun_any |=> o_rerun_valid;
  endproperty
  a_rerun_served :
  assert property (p_rerun_served);
`endif

endmodule

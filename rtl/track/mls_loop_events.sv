// Event sources of the loop engine and their one-per-cycle arbiter.
module mls_loop_events
  import mls_pkg::*;
#(
    parameter int unsigned LANE_CHANNELS = 16
) (
    input logic   i_clk,
    input logic   i_rst_n,
    input stime_t i_time,

    // DUMP PROGRAM
    input logic               i_commit,
    input logic               i_ev_track,
    input logic               i_ev_loss,
    input logic               i_slip,
    input chan_t              i_channel,
    input stime_t             i_sample,
    input logic        [15:0] i_cn0,
    input logic signed [15:0] i_pli,
    input logic        [31:0] i_envelope,
    input logic signed [31:0] i_pll,

    // LATE REPORTS
    input logic              i_upd_late    [LANES],
    input logic              i_load_refused[LANES],
    input logic [SLOT_W-1:0] i_late_slot   [LANES],

    output logic          o_event_valid,
    output event_t        o_event,
    output logic   [31:0] o_drops
);

  localparam int unsigned EVENT_SOURCES = 4;

  typedef enum logic [1:0] {
    EV_SRC_LOCK  = 2'd0,
    EV_SRC_SLIP  = 2'd1,
    EV_SRC_LANE0 = 2'd2,
    EV_SRC_LANE1 = 2'd3
  } event_source_e;

  logic                       src_valid_r   [EVENT_SOURCES];
  event_t                     src_event_r   [EVENT_SOURCES];
  logic   [EVENT_SOURCES-1:0] grant;
  logic                       event_valid_r;
  event_t                     event_r;
  event_t                     lock_event;
  event_t                     slip_event;
  logic   [              1:0] late_drop;

  always_comb begin
    grant = '0;
    for (int src = 0; src < EVENT_SOURCES; src++) begin
      if (src_valid_r[src] && (grant == '0)) begin
        grant[src] = 1'b1;
      end
    end

    lock_event         = '0;
    lock_event.code    = i_ev_track ? EV_TRACK : EV_LOSS_OF_LOCK;
    lock_event.channel = 8'(i_channel);
    lock_event.sample  = i_sample;
    lock_event.args[0] = i_ev_track ? 32'(i_cn0) : 32'($signed(i_pli));
    lock_event.args[1] = i_ev_track ? 32'($signed(i_pli)) : i_envelope;

    slip_event         = '0;
    slip_event.code    = EV_CYCLE_SLIP;
    slip_event.channel = 8'(i_channel);
    slip_event.sample  = i_sample;
    slip_event.args[0] = i_pll;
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
      if (i_commit && (i_ev_track || i_ev_loss)) begin
        src_valid_r[EV_SRC_LOCK] <= 1'b1;
      end
      if (i_commit && i_slip) begin
        src_valid_r[EV_SRC_SLIP] <= 1'b1;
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

`ifndef SYNTHESIS
  property p_one_lock_event;
    @(posedge i_clk) disable iff (!i_rst_n) i_commit |-> !(i_ev_track && i_ev_loss);
  endproperty
  a_one_lock_event :
  assert property (p_one_lock_event);

  property p_program_events_drained;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_commit |-> !src_valid_r[EV_SRC_LOCK] && !src_valid_r[EV_SRC_SLIP];
  endproperty
  a_program_events_drained :
  assert property (p_program_events_drained);
`endif

endmodule

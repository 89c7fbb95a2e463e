// Command, state-load and reload-report queues of the loop engine with their admission.
module mls_loop_inputs
  import mls_pkg::*;
  import mls_loop_pkg::*;
#(
    parameter int unsigned CHANNELS   = 32,
    parameter int unsigned CODE_CHIPS = 10230
) (
    input logic   i_clk,
    input logic   i_rst_n,
    input stime_t i_time,

    // SOURCES
    input logic                     i_cmd_valid,
    input chan_cmd_t                i_cmd,
    input logic                     i_vload_valid,
    input state_load_t              i_vload,
    input logic                     i_reload_done  [   LANES],
    input logic        [SLOT_W-1:0] i_reload_slot  [   LANES],
    input logic                     i_reload_ok    [   LANES],
    input chan_state_e              i_chan_state   [CHANNELS],
    input logic                     i_handover_mark[CHANNELS],
    input chan_cfg_t                i_chan_cfg     [CHANNELS],

    // QUEUE HEADS
    output logic           o_cmd_valid,
    output chan_cmd_t      o_cmd,
    output logic           o_vload_valid,
    output state_load_t    o_vload,
    output logic           o_report_valid,
    output reload_report_t o_report,

    // PROGRAM STARTS AND THEIR OUTCOME
    input  logic        i_cmd_pop,
    input  logic        i_vload_pop,
    input  logic        i_report_pop,
    output logic        o_cmd_run,
    output logic        o_vload_run,
    output logic        o_report_error,
    output logic        o_report_arm,
    output logic [31:0] o_cmd_drops
);

  localparam int unsigned INDEX_W = (CHANNELS > 1) ? $clog2(CHANNELS) : 1;
  localparam int unsigned LANE_CHANNELS = CHANNELS / LANES;
  localparam int unsigned CMD_DEPTH = 4;
  localparam int unsigned VLOAD_DEPTH = 2;
  localparam int unsigned REPORT_DEPTH = 4;

  // COMMAND AND LOAD QUEUES
  logic cmd_drop;
  logic vload_drop;

  mls_loop_queue #(
      .DEPTH  (CMD_DEPTH),
      .ENTRY_T(chan_cmd_t)
  ) u_cmd_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_cmd_valid && ((i_cmd.op == CMD_START) || (i_cmd.op == CMD_STOP))),
      .i_entry(i_cmd),
      .i_pop  (i_cmd_pop),
      .o_valid(o_cmd_valid),
      .o_entry(o_cmd),
      .o_drop (cmd_drop)
  );

  mls_loop_queue #(
      .DEPTH  (VLOAD_DEPTH),
      .ENTRY_T(state_load_t)
  ) u_vload_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_vload_valid),
      .i_entry(i_vload),
      .i_pop  (i_vload_pop),
      .o_valid(o_vload_valid),
      .o_entry(o_vload),
      .o_drop (vload_drop)
  );

  // RELOAD REPORTS
  // The DMA runs one reload at a time, so at most one lane reports in a cycle.
  logic           report_drop;
  reload_report_t report_in;

  always_comb begin
    report_in.channel = i_reload_done[1] ? chan_t'(LANE_CHANNELS + 32'(i_reload_slot[1]))
                                         : chan_t'(i_reload_slot[0]);
    report_in.ok = i_reload_done[1] ? i_reload_ok[1] : i_reload_ok[0];
    report_in.sample = i_time;
  end

  mls_loop_queue #(
      .DEPTH  (REPORT_DEPTH),
      .ENTRY_T(reload_report_t)
  ) u_report_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_reload_done[0] || i_reload_done[1]),
      .i_entry(report_in),
      .i_pop  (i_report_pop),
      .o_valid(o_report_valid),
      .o_entry(o_report),
      .o_drop (report_drop)
  );

  // ADMISSION
  // A start or state load for a channel in ERROR, a handover load whose handover was aborted
  // or never requested, and a reacquisition load for a channel that has left REACQ are popped and
  // dropped.
  logic cmd_refused;
  logic vload_refused;
  logic report_ignored;
  logic cmd_no_room;
  logic vload_no_room;

  // E1 LENGTHS
  // An E1 start or load whose code or dump length the build cannot hold is dropped as well, so the
  // lane never reads past the channel's code area. Every channel is checked a cycle ahead to keep
  // the comparisons off the admission path.
  logic [CHANNELS-1:0] no_room_r;

  function automatic logic no_room(signal_e signal, logic [CHIP_W-1:0] code_len,
                                   logic [CHIP_W-1:0] dump_chips);
    return (signal == SIG_E1)
        && ((32'(code_len) > CODE_CHIPS) || (dump_chips == '0) || (dump_chips > code_len));
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      no_room_r <= '0;
    end else begin
      for (int c = 0; c < CHANNELS; c++) begin
        no_room_r[c] <=
            no_room(i_chan_cfg[c].signal_type, i_chan_cfg[c].code_len, i_chan_cfg[c].dump_chips);
      end
    end
  end

  always_comb begin
    cmd_no_room = no_room_r[INDEX_W'(o_cmd.channel)];
    vload_no_room = no_room_r[INDEX_W'(o_vload.channel)];
    cmd_refused = (o_cmd.op == CMD_START)
               && ((i_chan_state[INDEX_W'(o_cmd.channel)] == ST_ERROR) || cmd_no_room);
    vload_refused = (i_chan_state[INDEX_W'(o_vload.channel)] == ST_ERROR) || vload_no_room
                 || ((o_vload.kind == TASK_HANDOVER) && !i_handover_mark[INDEX_W'(o_vload.channel)])
                 || ((o_vload.kind == TASK_REACQ) && (i_chan_state[INDEX_W'(o_vload.channel)] != ST_REACQ));
    report_ignored = (i_chan_state[INDEX_W'(o_report.channel)] == ST_IDLE)
                  || (i_chan_state[INDEX_W'(o_report.channel)] == ST_ERROR);
    o_cmd_run = i_cmd_pop && !cmd_refused;
    o_vload_run = i_vload_pop && !vload_refused;
    o_report_error = i_report_pop && !report_ignored && !o_report.ok;
    o_report_arm = i_report_pop && !report_ignored && o_report.ok;
  end

  // COMMAND DROPS
  logic [31:0] cmd_drops_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_drops_r <= '0;
    end else begin
      cmd_drops_r <= cmd_drops_r + 32'(cmd_drop) + 32'(vload_drop)
                   + 32'(i_cmd_pop && cmd_refused) + 32'(i_vload_pop && vload_refused);
    end
  end

  assign o_cmd_drops = cmd_drops_r;

`ifndef SYNTHESIS
  property p_report_room;
    @(posedge i_clk) disable iff (!i_rst_n) !report_drop && !(i_reload_done[0] && i_reload_done[1]);
  endproperty
  a_report_room :
  assert property (p_report_room);

  property p_one_pop;
    @(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        {i_cmd_pop, i_vload_pop, i_report_pop}
    );
  endproperty
  a_one_pop :
  assert property (p_one_pop);
`endif

endmodule

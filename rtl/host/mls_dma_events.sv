// Event-record formatter and the arbiters of the event ring's two staging buffers.
module mls_dma_events
  import mls_pkg::*;
(
    // DROPPING SOURCES
    input  logic   i_loop_valid,  // never waits
    output logic   o_loop_ready,
    input  event_t i_loop,
    input  logic   i_load_valid,
    output logic   o_load_ready,
    input  event_t i_load,
    input  logic   i_tb_valid,
    output logic   o_tb_ready,
    input  event_t i_tb,

    // WAITING SOURCES
    input  logic        i_ver_valid,
    output logic        o_ver_ready,
    input  event_t      i_ver,
    input  logic        i_acq_valid,
    output logic        o_acq_ready,
    input  acq_result_t i_acq,

    // DROP STAGE
    input  logic              i_drop_ready,
    output logic              o_drop_push,
    output logic [3:0][255:0] o_drop_rec,

    // WAIT STAGE
    input  logic              i_wait_ready,
    output logic              o_wait_push,
    output logic [3:0][255:0] o_wait_rec,
    output logic [2:0]        o_wait_used,

    // FLAGS
    output logic o_loop_drop,
    output logic o_parity,
    output logic o_load_late
);

  localparam int unsigned CAND_BITS = 48;

  event_t              drop_event;
  event_t              wait_event;
  logic                drop_valid;
  logic   [15:0][63:0] drop_beats;
  logic   [15:0][63:0] wait_beats;

  function automatic logic [15:0][63:0] event_beats(event_t ev);
    logic [15:0][63:0] beats;
    beats           = '0;
    beats[0][7:0]   = REC_EVENT;
    beats[0][15:8]  = ev.channel;
    beats[0][23:16] = ev.code;
    beats[0][31:24] = ev.id;
    beats[0][39:32] = ev.flags;
    beats[1]        = ev.sample;
    beats[2]        = {ev.args[1], ev.args[0]};
    beats[3]        = {ev.args[3], ev.args[2]};
    return beats;
  endfunction

  // DROP STAGE PRIORITY
  // The loop engine cannot wait, so it comes first.
  always_comb begin
    o_loop_ready = i_drop_ready;
    o_load_ready = i_drop_ready && !i_loop_valid;
    o_tb_ready   = i_drop_ready && !i_loop_valid && !i_load_valid;

    drop_valid   = 1'b1;
    if (i_loop_valid) begin
      drop_event = i_loop;
    end else if (i_load_valid) begin
      drop_event = i_load;
    end else begin
      drop_event = i_tb;
      drop_valid = i_tb_valid;
    end
  end

  assign drop_beats  = event_beats(drop_event);
  assign o_drop_rec  = drop_beats;
  assign o_drop_push = i_drop_ready && drop_valid;

  // WAIT STAGE PRIORITY
  assign o_ver_ready = i_wait_ready;
  assign o_acq_ready = i_wait_ready && !i_ver_valid;
  assign wait_event  = i_ver;

  always_comb begin
    wait_beats = event_beats(wait_event);
    if (!i_ver_valid) begin
      wait_beats           = '0;
      wait_beats[0][7:0]   = REC_EVENT;
      wait_beats[0][15:8]  = 8'(i_acq.channel);
      wait_beats[0][23:16] = EV_ACQ_RESULT;
      wait_beats[0][31:24] = i_acq.id;
      wait_beats[1]        = i_acq.start;
      wait_beats[2]        = i_acq.floor_sum;
      wait_beats[3][7:0]   = i_acq.floor_exponent;
      wait_beats[3][8]     = i_acq.capture_bad;
      wait_beats[3][9]     = i_acq.aborted;
      wait_beats[3][10]    = i_acq.pass_floor;
      wait_beats[3][11]    = i_acq.pass_second;
      wait_beats[3][15:12] = i_acq.count;
      wait_beats[3][63:32] = i_acq.saturated;
      for (int i = 0; i < CANDIDATES; i++) begin
        wait_beats[4+i][CAND_BITS-1:0] = i_acq.cands[i][CAND_BITS-1:0];
      end
    end
  end

  assign o_wait_rec = wait_beats;
  assign o_wait_used = i_ver_valid ? 3'd1 : 3'd3;
  assign o_wait_push = i_wait_ready && (i_ver_valid || i_acq_valid);

  // FLAGS
  assign o_loop_drop = i_loop_valid && !i_drop_ready;
  assign o_parity    = (i_loop_valid && (i_loop.code == EV_PARITY)) ||
                       (i_ver_valid && o_ver_ready && (i_ver.code == EV_PARITY));
  assign o_load_late = (i_loop_valid && (i_loop.code == EV_LOAD_LATE)) ||
                       (i_ver_valid && o_ver_ready && (i_ver.code == EV_LOAD_LATE));

endmodule

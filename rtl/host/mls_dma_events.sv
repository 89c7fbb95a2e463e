// Event-record formatter and the arbiter of the event sources.
module mls_dma_events
  import mls_pkg::*;
(
    // SOURCES
    input  logic        i_loop_valid,  // never waits
    output logic        o_loop_ready,
    input  event_t      i_loop,
    input  logic        i_load_valid,
    output logic        o_load_ready,
    input  event_t      i_load,
    input  logic        i_ver_valid,
    output logic        o_ver_ready,
    input  event_t      i_ver,
    input  logic        i_tb_valid,
    output logic        o_tb_ready,
    input  event_t      i_tb,
    input  logic        i_acq_valid,
    output logic        o_acq_ready,
    input  acq_result_t i_acq,

    // EVENT STAGE
    input  logic              i_stage_ready,
    output logic              o_push,
    output logic [3:0][255:0] o_rec,
    output logic [2:0]        o_used,

    // FLAGS
    output logic o_loop_drop,
    output logic o_parity,
    output logic o_load_late
);

  localparam int unsigned CAND_BITS = 48;

  event_t              chosen;
  logic                plain_valid;
  logic   [15:0][63:0] beats;

  // PRIORITY
  // The loop engine cannot wait, so it comes first and the waiting sources take the rest.
  always_comb begin
    o_loop_ready = i_stage_ready;
    o_load_ready = i_stage_ready && !i_loop_valid;
    o_ver_ready  = i_stage_ready && !i_loop_valid && !i_load_valid;
    o_tb_ready   = i_stage_ready && !i_loop_valid && !i_load_valid && !i_ver_valid;
    o_acq_ready  = i_stage_ready && !i_loop_valid && !i_load_valid && !i_ver_valid && !i_tb_valid;

    plain_valid  = 1'b1;
    if (i_loop_valid) begin
      chosen = i_loop;
    end else if (i_load_valid) begin
      chosen = i_load;
    end else if (i_ver_valid) begin
      chosen = i_ver;
    end else if (i_tb_valid) begin
      chosen = i_tb;
    end else begin
      chosen      = i_loop;
      plain_valid = 1'b0;
    end
  end

  // RECORD LAYOUT
  always_comb begin
    beats = '0;
    if (plain_valid) begin
      beats[0][7:0]   = REC_EVENT;
      beats[0][15:8]  = chosen.channel;
      beats[0][23:16] = chosen.code;
      beats[0][31:24] = chosen.id;
      beats[0][39:32] = chosen.flags;
      beats[1]        = chosen.sample;
      beats[2]        = {chosen.args[1], chosen.args[0]};
      beats[3]        = {chosen.args[3], chosen.args[2]};
    end else begin
      beats[0][7:0]   = REC_EVENT;
      beats[0][15:8]  = 8'(i_acq.channel);
      beats[0][23:16] = EV_ACQ_RESULT;
      beats[0][31:24] = i_acq.id;
      beats[1]        = i_acq.start;
      beats[2]        = i_acq.floor_sum;
      beats[3][7:0]   = i_acq.floor_exponent;
      beats[3][8]     = i_acq.capture_bad;
      beats[3][9]     = i_acq.aborted;
      beats[3][10]    = i_acq.pass_floor;
      beats[3][11]    = i_acq.pass_second;
      beats[3][15:12] = i_acq.count;
      beats[3][63:32] = i_acq.saturated;
      for (int i = 0; i < CANDIDATES; i++) begin
        beats[4+i][CAND_BITS-1:0] = i_acq.cands[i][CAND_BITS-1:0];
      end
    end
  end

  assign o_rec = beats;
  assign o_used = plain_valid ? 3'd1 : 3'd3;
  assign o_push = i_stage_ready && (plain_valid || i_acq_valid);

  // FLAGS
  assign o_loop_drop = i_loop_valid && !i_stage_ready;
  assign o_parity    = (i_loop_valid && (i_loop.code == EV_PARITY)) ||
                       (i_ver_valid && o_ver_ready && (i_ver.code == EV_PARITY));
  assign o_load_late = (i_loop_valid && (i_loop.code == EV_LOAD_LATE)) ||
                       (i_ver_valid && o_ver_ready && (i_ver.code == EV_LOAD_LATE));

endmodule

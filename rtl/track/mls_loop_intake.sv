// Dump intake of the loop engine from the two lane FIFOs, by sample, then lane, then slot.
module mls_loop_intake
  import mls_pkg::*;
#(
    parameter int unsigned CHANNELS = 32
) (
    input logic                 i_clk,
    input logic                 i_rst_n,
    input stime_t               i_time,
    input logic   [FRAME_W-1:0] i_frame_cycle,
    input logic   [       31:0] i_cycle,

    // LANE DUMP FIFOS
    input  logic  i_dump_valid[LANES],
    input  dump_t i_dump      [LANES],
    output logic  o_dump_pop  [LANES],

    // SEQUENCER
    input  logic        i_take,
    output logic        o_ready,
    output logic        o_lane,
    output logic [31:0] o_head_start  // cycle the taken dump reached its FIFO head
);

  localparam int unsigned LANE_CHANNELS = CHANNELS / LANES;
  localparam int unsigned DUMP_HEAD_DELAY = 6;  // slot cycle to FIFO head
  localparam int unsigned LANE0_LAST_HEAD = LANE_CHANNELS - 1 + DUMP_HEAD_DELAY;

  logic        head_seen_r [LANES];
  logic [31:0] head_time_r [LANES];
  logic        hold_lane1;
  logic        lane1_ready;

  // Lane 0 can still deliver a dump of the current sample until its last populated slot has
  // reached the FIFO head, so a lane 1 dump of that sample waits for that cycle.
  assign hold_lane1 = !i_dump_valid[0] && (i_dump[1].sample == i_time)
                   && (32'(i_frame_cycle) < LANE0_LAST_HEAD);

  always_comb begin
    if (i_dump_valid[0] && i_dump_valid[1]) begin
      o_lane = (i_dump[1].sample < i_dump[0].sample);
    end else begin
      o_lane = !i_dump_valid[0];
    end
    lane1_ready  = i_dump_valid[1] && !hold_lane1;
    o_ready      = i_dump_valid[0] || lane1_ready;
    o_head_start = head_seen_r[o_lane] ? head_time_r[o_lane] : i_cycle;
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_intake
    assign o_dump_pop[lane] = i_take && (o_lane == 1'(lane));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        head_seen_r[lane] <= 1'b0;
        head_time_r[lane] <= '0;
      end else if (o_dump_pop[lane]) begin
        head_seen_r[lane] <= 1'b0;
      end else if (i_dump_valid[lane] && !head_seen_r[lane]) begin
        head_seen_r[lane] <= 1'b1;
        head_time_r[lane] <= i_cycle;
      end
    end
  end

`ifndef SYNTHESIS
  property p_lane_order;
    @(posedge i_clk) disable iff (!i_rst_n)
      (o_dump_pop[0] && i_dump_valid[1]) |-> (i_dump[0].sample <= i_dump[1].sample);
  endproperty
  a_lane_order :
  assert property (p_lane_order);

  property p_lane0_first_in_sample;
    @(posedge i_clk) disable iff (!i_rst_n)
      (o_dump_pop[1] && !i_dump_valid[0])
        |-> ((i_dump[1].sample != i_time) || (32'(i_frame_cycle) >= LANE0_LAST_HEAD));
  endproperty
  a_lane0_first_in_sample :
  assert property (p_lane0_first_in_sample);

  property p_one_pop;
    @(posedge i_clk) disable iff (!i_rst_n) !(o_dump_pop[0] && o_dump_pop[1]);
  endproperty
  a_one_pop :
  assert property (p_one_pop);

  property p_pop_valid;
    @(posedge i_clk) disable iff (!i_rst_n)
      (o_dump_pop[0] |-> i_dump_valid[0]) and (o_dump_pop[1] |-> i_dump_valid[1]);
  endproperty
  a_pop_valid :
  assert property (p_pop_valid);

  initial begin
    assert (LANE0_LAST_HEAD < FRAME_CYCLES)
    else $error("lane 0 dumps must reach the FIFO within their frame");
  end
`endif

endmodule

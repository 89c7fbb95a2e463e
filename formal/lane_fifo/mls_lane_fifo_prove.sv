// Proof harness of the lane dump FIFO: bound, head held, nothing lost or duplicated, order.
module mls_lane_fifo_prove
  import mls_pkg::*;
#(
    parameter int unsigned TAG_W = 4  // low dump bits compared, the rest ride along
) (
    input logic  i_clk,
    input logic  i_rst_n,
    input logic  i_push,
    input dump_t i_dump,
    input logic  i_pop,
    input logic  i_track   // picks the tracked push
);

  localparam int unsigned COUNT_W = $clog2(FIFO_DEPTH) + 2;

  logic  valid;
  dump_t dump;
  logic  full;

  mls_lane_fifo u_dut (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_push),
      .i_dump (i_dump),
      .o_valid(valid),
      .i_pop  (i_pop),
      .o_dump (dump),
      .o_full (full)
  );

  // OCCUPANCY
  // Entries in the RAM plus the one held at the head
  logic [COUNT_W-1:0] held;

  assign held = COUNT_W'(u_dut.stored_r) + COUNT_W'(valid);

  // TRACKED ENTRY
  logic               tracking_r;
  logic [COUNT_W-1:0] ahead_r;
  logic [  TAG_W-1:0] tracked_r;
  logic               track_start;
  logic               track_leave;

  assign track_start = i_push && i_track && !tracking_r;
  assign track_leave = tracking_r && i_pop && (ahead_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tracking_r <= 1'b0;
      ahead_r    <= '0;
    end else if (track_leave) begin
      tracking_r <= 1'b0;
    end else if (track_start) begin
      tracking_r <= 1'b1;
      ahead_r    <= held - COUNT_W'(i_pop);
    end else if (tracking_r && i_pop) begin
      ahead_r <= ahead_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (track_start) begin
      tracked_r <= i_dump[TAG_W-1:0];
    end
  end

  // STORED TAGS
  // The tags sit in the low bits of the first macro column
  localparam int unsigned PTR_W = $clog2(FIFO_DEPTH);

  logic [TAG_W-1:0] stored_tag[FIFO_DEPTH];
  logic [PTR_W-1:0] tracked_slot;

  for (genvar slot = 0; slot < FIFO_DEPTH; slot++) begin : g_stored
    assign stored_tag[slot] = u_dut.u_ram.g_macros.g_row[0].g_column[0].g_32x46.u_macro.mem[slot][TAG_W-1:0];
  end

  assign tracked_slot = u_dut.read_ptr_r + PTR_W'(ahead_r - COUNT_W'(valid));

  logic unused_dump;

  assign unused_dump = ^dump[$bits(dump_t)-1:TAG_W];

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
  m_push_not_full :
  assume property (@(posedge i_clk) !i_rst_n || !i_push || !full);
  m_pop_when_valid :
  assume property (@(posedge i_clk) !i_rst_n || !i_pop || valid);

  a_stored_bound :
  assert property (@(posedge i_clk) !started_r || !i_rst_n || 32'(u_dut.stored_r) <= FIFO_DEPTH);
  a_pointers_agree :
  assert property (@(posedge i_clk) !started_r || !i_rst_n || (u_dut.write_ptr_r - u_dut.read_ptr_r) == u_dut.stored_r[$clog2(
      FIFO_DEPTH
  )-1:0]);
  a_head_held :
  assert property (@(posedge i_clk) !started_r || !$past(
      i_rst_n && valid && !i_pop
  ) || !i_rst_n || (valid && dump[TAG_W-1:0] == $past(
      dump[TAG_W-1:0]
  )));
  a_tracked_inside :
  assert property (@(posedge i_clk) !started_r || !i_rst_n || !tracking_r || ahead_r < held);
  a_tracked_order :
  assert property (@(posedge i_clk) !started_r || !i_rst_n || !track_leave || dump[TAG_W-1:0] == tracked_r);
  a_tracked_held :
  assert property (@(posedge i_clk) !started_r || !i_rst_n || !tracking_r || ahead_r != '0 || !valid || dump[TAG_W-1:0] == tracked_r);
  a_tracked_stored :
  assert property (@(posedge i_clk) !started_r || !i_rst_n || !tracking_r || (ahead_r == '0 && valid) || stored_tag[tracked_slot] == tracked_r);

  c_tracked_behind_full :
  cover property (@(posedge i_clk) started_r && i_rst_n && track_leave && $past(full));
`else
  a_stored_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(u_dut.stored_r) <= FIFO_DEPTH);
  a_head_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid && !i_pop |=> valid && dump[TAG_W-1:0] == $past(
      dump[TAG_W-1:0]
  ));
  a_tracked_inside :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tracking_r |-> ahead_r < held);
  a_tracked_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    track_leave |-> dump[TAG_W-1:0] == tracked_r);
  a_tracked_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    tracking_r && ahead_r == '0 && valid |-> dump[TAG_W-1:0] == tracked_r);
  a_tracked_stored :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    tracking_r && !(ahead_r == '0 && valid) |-> stored_tag[tracked_slot] == tracked_r);
`endif

endmodule

// Proof harness of the loop engine queue: bound, drops, order.
module mls_loop_queue_prove #(
    parameter  int unsigned DEPTH   = 4,
    parameter  int unsigned WIDTH   = 4,
    localparam int unsigned PTR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned COUNT_W = PTR_W + 1
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_push,
    input logic [WIDTH-1:0] i_entry,
    input logic             i_pop,
    input logic             i_track   // picks the tracked push
);

  typedef logic [WIDTH-1:0] entry_t;

  logic   valid;
  entry_t entry;
  logic   drop;
  logic   accept;

  mls_loop_queue #(
      .DEPTH  (DEPTH),
      .ENTRY_T(entry_t)
  ) u_dut (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_push),
      .i_entry(i_entry),
      .i_pop  (i_pop),
      .o_valid(valid),
      .o_entry(entry),
      .o_drop (drop)
  );

  assign accept = i_push && !drop;

  // TRACKED ENTRY
  logic                 tracking_r;
  logic   [COUNT_W-1:0] ahead_r;
  entry_t               tracked_r;
  logic                 track_start;
  logic                 track_leave;

  assign track_start = accept && i_track && !tracking_r;
  assign track_leave = tracking_r && i_pop && (ahead_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tracking_r <= 1'b0;
      ahead_r    <= '0;
    end else if (track_leave) begin
      tracking_r <= 1'b0;
    end else if (track_start) begin
      tracking_r <= 1'b1;
      ahead_r    <= u_dut.count_r - COUNT_W'(i_pop);
    end else if (tracking_r && i_pop) begin
      ahead_r <= ahead_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (track_start) begin
      tracked_r <= i_entry;
    end
  end

  // QUEUE CONTENTS
  entry_t             stored       [DEPTH];
  logic   [  PTR_W:0] tracked_slot;
  logic   [COUNT_W:0] occupied;

  for (genvar slot = 0; slot < DEPTH; slot++) begin : g_stored
    assign stored[slot] = u_dut.entry_r[slot];
  end

  always_comb begin
    tracked_slot = (PTR_W + 1)'(u_dut.head_r) + (PTR_W + 1)'(ahead_r);
    if (tracked_slot >= (PTR_W + 1)'(DEPTH)) begin
      tracked_slot = tracked_slot - (PTR_W + 1)'(DEPTH);
    end
    occupied = (COUNT_W + 1)'(u_dut.tail_r) + (COUNT_W + 1)'(DEPTH) - (COUNT_W + 1)'(u_dut.head_r);
    if (occupied >= (COUNT_W + 1)'(DEPTH)) begin
      occupied = occupied - (COUNT_W + 1)'(DEPTH);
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
  m_pop_when_valid :
  assume property (@(posedge i_clk) !i_rst_n || !i_pop || valid);

  a_count_bound :
  assert property (@(posedge i_clk) !started_r || !i_rst_n || u_dut.count_r <= COUNT_W'(DEPTH));
  a_drop_only_full :
  assert property (@(posedge i_clk) !started_r || !i_rst_n || !drop || (u_dut.count_r == COUNT_W'(DEPTH) && !i_pop));
  a_drop_keeps_count :
  assert property (@(posedge i_clk) !started_r || !$past(
      i_rst_n && drop
  ) || !i_rst_n || u_dut.count_r == $past(
      u_dut.count_r
  ));
  a_pointers_agree :
  assert property (@(posedge i_clk) !started_r || !i_rst_n || u_dut.count_r == COUNT_W'(DEPTH) || occupied == (COUNT_W + 1)'(u_dut.count_r));
  a_full_pointers :
  assert property (@(posedge i_clk) !started_r || !i_rst_n || u_dut.count_r != COUNT_W'(DEPTH) || u_dut.tail_r == u_dut.head_r);
  a_pointers_range :
  assert property (@(posedge i_clk) !started_r || !i_rst_n || (32'(u_dut.head_r) < DEPTH && 32'(u_dut.tail_r) < DEPTH));
  a_tracked_inside :
  assert property (@(posedge i_clk) !started_r || !i_rst_n || !tracking_r || ahead_r < u_dut.count_r);
  a_tracked_stored :
  assert property (@(posedge i_clk) !started_r || !i_rst_n || !tracking_r || stored[tracked_slot[PTR_W-1:0]] == tracked_r);
  a_tracked_order :
  assert property (@(posedge i_clk) !started_r || !i_rst_n || !track_leave || entry == tracked_r);

  c_tracked_behind_full :
  cover property (@(posedge i_clk) started_r && i_rst_n && track_leave && $past(
      u_dut.count_r == COUNT_W'(DEPTH)
  ));
`else
  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) u_dut.count_r <= COUNT_W'(DEPTH));
  a_drop_only_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    drop |-> u_dut.count_r == COUNT_W'(DEPTH) && !i_pop);
  a_drop_keeps_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drop |=> u_dut.count_r == $past(
      u_dut.count_r
  ));
  a_tracked_inside :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tracking_r |-> ahead_r < u_dut.count_r);
  a_tracked_stored :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    tracking_r |-> stored[tracked_slot[PTR_W-1:0]] == tracked_r);
  a_tracked_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) track_leave |-> entry == tracked_r);
  a_pointers_agree :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    u_dut.count_r != COUNT_W'(DEPTH) |-> occupied == (COUNT_W + 1)'(u_dut.count_r));
  a_full_pointers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    u_dut.count_r == COUNT_W'(DEPTH) |-> u_dut.tail_r == u_dut.head_r);
  a_pointers_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(u_dut.head_r) < DEPTH && 32'(u_dut.tail_r) < DEPTH);
`endif

endmodule

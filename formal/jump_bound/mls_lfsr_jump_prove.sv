// Proof harness of the LFSR jump engine: one response per request, in order, within the latency bound.
module mls_lfsr_jump_prove
  import mls_pkg::*;
#(
    parameter int unsigned TAP_BITS = 2   // low tap bits left free, the rest held at 0
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_req_valid,
    input logic        [31:0] i_req_taps,
    input logic        [31:0] i_req_init,
    input logic        [19:0] i_req_length,
    input logic        [19:0] i_req_base,
    input logic signed [20:0] i_req_delta,
    input logic               i_track        // picks the tracked request
);

  localparam int unsigned TAG_W = 8;
  localparam int unsigned WAIT_W = 10;
  localparam int unsigned OUT_W = 4;

  logic              req_ready;
  logic              rsp_valid;
  logic [      31:0] rsp_state;
  logic [      19:0] rsp_position;
  logic [ TAG_W-1:0] rsp_tag;
  logic [ TAG_W-1:0] tag_r;
  logic              accept;

  mls_lfsr_jump #(
      .TAG_W(TAG_W)
  ) u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_req_valid   (i_req_valid),
      .o_req_ready   (req_ready),
      .i_req_taps    (i_req_taps),
      .i_req_init    (i_req_init),
      .i_req_length  (i_req_length),
      .i_req_base    (i_req_base),
      .i_req_delta   (i_req_delta),
      .i_req_tag     (tag_r),
      .o_rsp_valid   (rsp_valid),
      .o_rsp_state   (rsp_state),
      .o_rsp_position(rsp_position),
      .o_rsp_tag     (rsp_tag)
  );

  assign accept = i_req_valid && req_ready;

  // REQUEST TAGS
  // Tags count accepted requests, so they stay unique while fewer than 256 are in flight.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_r <= '0;
    end else if (accept) begin
      tag_r <= tag_r + 1'b1;
    end
  end

  // TRACKED REQUEST
  logic [ OUT_W-1:0] outstanding_r;
  logic              tracking_r;
  logic [ OUT_W-1:0] ahead_r;
  logic [ TAG_W-1:0] tracked_tag_r;
  logic [WAIT_W-1:0] wait_r;
  logic              track_start;
  logic              track_leave;

  assign track_start = accept && i_track && !tracking_r;
  assign track_leave = tracking_r && rsp_valid && (ahead_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outstanding_r <= '0;
      tracking_r    <= 1'b0;
      ahead_r       <= '0;
      tracked_tag_r <= '0;
      wait_r        <= '0;
    end else begin
      outstanding_r <= outstanding_r + OUT_W'(accept) - OUT_W'(rsp_valid);
      if (track_leave) begin
        tracking_r <= 1'b0;
      end else if (track_start) begin
        tracking_r    <= 1'b1;
        ahead_r       <= outstanding_r - OUT_W'(rsp_valid);
        tracked_tag_r <= tag_r;
        wait_r        <= '0;
      end else if (tracking_r) begin
        if (rsp_valid) begin
          ahead_r <= ahead_r - 1'b1;
        end
        if (wait_r != '1) begin
          wait_r <= wait_r + 1'b1;
        end
      end
    end
  end

  // ENGINE PROGRESS
  // Cycles until the tracked response appears, read from the engine's own counters. The head
  // waits for a free unit in its phase slot or, without a held tap set, for idle units, a matrix
  // build and then a unit. A unit answers 82 cycles after its dispatch.
  localparam int unsigned UNITS = 4;
  localparam int unsigned LAST_STAGE = 19;
  localparam int unsigned BUILD_CYCLES = 423;  // from the first square to the response
  localparam int unsigned UNIT_CYCLES = 82;

  logic        [UNITS-1:0]       unit_busy;  // active, or finishing with its last read
  logic        [UNITS-1:0]       unit_finishing;
  int unsigned                   unit_age        [UNITS];  // cycles since the dispatch, less one
  int unsigned                   unit_free       [UNITS];  // cycles until the unit is free
  int unsigned                   units_free;
  int unsigned                   dispatch_wait;
  int unsigned                   younger         [UNITS];
  int unsigned                   busy_count;
  logic        [TAG_W-1:0]       tracked_rank;
  logic                          in_head;
  logic        [UNITS-1:0]       in_unit;
  logic                          at_response;
  int unsigned                   remaining;
  logic                          build_count_legal;
  logic                          build_sets_legal;
  logic                          units_legal;
  logic                          ranks_legal;
  logic                          tracked_legal;

  always_comb begin
    int unsigned lower;
    int unsigned slot;
    units_free    = 0;
    dispatch_wait = '1;
    busy_count    = 0;
    units_legal   = 1'b1;
    for (int u = 0; u < int'(UNITS); u++) begin
      unit_busy[u]      = u_dut.unit_active_r[u] || u_dut.read_valid_r[u];
      unit_finishing[u] = u_dut.read_valid_r[u] && !u_dut.unit_active_r[u];
      unit_age[u]       = unit_finishing[u] ? 32'd80 :
                          4 * 32'(u_dut.unit_stage_r[u]) + 32'(2'(u_dut.phase_r - 2'(u)));
      unit_free[u]      = u_dut.unit_active_r[u] ? 32'd81 - unit_age[u] :
                          u_dut.read_valid_r[u] ? 32'd1 : 32'd0;
      if (unit_free[u] > units_free) begin
        units_free = unit_free[u];
      end
      lower = (unit_free[u] > 32'(!u_dut.head_placed_r)) ? unit_free[u] : 32'(!u_dut.head_placed_r);
      slot  = lower + 32'(2'(2'(u) - 2'd1 - u_dut.phase_r - 2'(lower)));
      if (slot < dispatch_wait) begin
        dispatch_wait = slot;
      end
      busy_count = busy_count + 32'(unit_busy[u]);
      if (u_dut.unit_active_r[u] && 32'(u_dut.unit_stage_r[u]) > LAST_STAGE) begin
        units_legal = 1'b0;
      end
      if (u_dut.read_valid_r[u] && (u_dut.unit_active_r[u] == u_dut.read_last_r[u])) begin
        units_legal = 1'b0;
      end
    end
    for (int u = 0; u < int'(UNITS); u++) begin
      younger[u] = 0;
      for (int v = 0; v < int'(UNITS); v++) begin
        if (v != u && unit_busy[u] && unit_busy[v]) begin
          if (unit_age[v] < unit_age[u]) begin
            younger[u] = younger[u] + 1;
          end
          if (unit_age[v] == unit_age[u]) begin
            units_legal = 1'b0;
          end
        end
      end
    end
  end

  always_comb begin
    build_count_legal = 1'b1;
    if (u_dut.build_active_r) begin
      if (u_dut.build_first_r) begin
        build_count_legal = (u_dut.build_stage_r == '0) && (u_dut.build_step_r == '0);
      end else if (u_dut.build_stage_r < 5'd18) begin
        build_count_legal = u_dut.build_step_r <= 5'd17;
      end else begin
        build_count_legal = (u_dut.build_stage_r == 5'd18) && (u_dut.build_step_r <= 5'd16);
      end
    end
  end

  assign build_sets_legal = !u_dut.build_active_r ||
      (u_dut.head_valid_r && (unit_busy == '0) && !u_dut.head_hit &&
       (u_dut.set_taps_r[u_dut.build_set_r] == u_dut.head_taps_r) &&
       !u_dut.set_valid_r[u_dut.build_set_r]);

  always_comb begin
    ranks_legal = (outstanding_r == OUT_W'(32'(u_dut.head_valid_r) + busy_count + 32'(rsp_valid))) &&
                  (!u_dut.head_placed_r || u_dut.head_valid_r) &&
                  (!u_dut.head_valid_r || (u_dut.head_tag_r == tag_r - 1'b1)) &&
                  (!rsp_valid || (32'(TAG_W'(tag_r - rsp_tag)) ==
                                  1 + 32'(u_dut.head_valid_r) + busy_count));
    for (int u = 0; u < int'(UNITS); u++) begin
      if (unit_busy[u] && (32'(TAG_W'(tag_r - u_dut.unit_tag_r[u])) !=
                           1 + 32'(u_dut.head_valid_r) + younger[u])) begin
        ranks_legal = 1'b0;
      end
    end
  end

  always_comb begin
    tracked_rank = tag_r - tracked_tag_r;
    in_head      = u_dut.head_valid_r && (u_dut.head_tag_r == tracked_tag_r);
    at_response  = rsp_valid && (rsp_tag == tracked_tag_r);
    remaining    = 0;
    for (int u = 0; u < int'(UNITS); u++) begin
      in_unit[u] = unit_busy[u] && (u_dut.unit_tag_r[u] == tracked_tag_r);
      if (in_unit[u]) begin
        remaining = unit_free[u];
      end
    end
    if (in_head) begin
      if (u_dut.build_active_r) begin
        remaining = u_dut.build_first_r ? BUILD_CYCLES + 1 :
            BUILD_CYCLES - 18 * 32'(u_dut.build_stage_r) - 32'(u_dut.build_step_r);
      end else if (u_dut.head_hit) begin
        remaining = dispatch_wait + UNIT_CYCLES;
      end else begin
        remaining = units_free + BUILD_CYCLES + 2;
      end
    end
    tracked_legal = (tracked_rank != '0) && (32'(tracked_rank) <= 32'(outstanding_r)) &&
                    (ahead_r == outstanding_r - OUT_W'(tracked_rank)) &&
                    ($countones({in_head, in_unit, at_response}) == 1) &&
                    (32'(wait_r) + remaining < JUMP_LATENCY_MAX);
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
  m_few_taps :
  assume property (@(posedge i_clk) (i_req_taps >> TAP_BITS) == '0);
  m_length :
  assume property (@(posedge i_clk) i_req_length != '0 && i_req_base < i_req_length);
  m_delta :
  assume property (@(posedge i_clk) (i_req_delta[20] ? 21'(-i_req_delta) : i_req_delta) < {1'b0, i_req_length});

  // A response needs more than 430 steps, past the reach of an open cover search, so the cover
  // task is held to one tracked request right after a single reset and leaves out the helpers.
`ifdef PROOF_COVER
  m_reset_once :
  assume property (@(posedge i_clk) !started_r || i_rst_n);
  m_one_request :
  assume property (@(posedge i_clk) i_req_valid == (tag_r == '0) && i_track);

  c_slow_response :
  cover property (@(posedge i_clk) started_r && i_rst_n && track_leave && 32'(wait_r) > 400);
`else
  a_response_owed :
  assert property (@(posedge i_clk) !started_r || !i_rst_n || !rsp_valid || outstanding_r != '0);
  a_tracked_inside :
  assert property (@(posedge i_clk) !started_r || !i_rst_n || !tracking_r || ahead_r < outstanding_r);
  a_tracked_order :
  assert property (@(posedge i_clk) !started_r || !i_rst_n || !track_leave || rsp_tag == tracked_tag_r);
  a_latency :
  assert property (@(posedge i_clk) !started_r || !i_rst_n || !tracking_r || 32'(wait_r) < JUMP_LATENCY_MAX);

  h_units :
  assert property (@(posedge i_clk) !started_r || !i_rst_n || units_legal);
  h_build_count :
  assert property (@(posedge i_clk) !started_r || !i_rst_n || build_count_legal);
  h_build_sets :
  assert property (@(posedge i_clk) !started_r || !i_rst_n || build_sets_legal);
  h_ranks :
  assert property (@(posedge i_clk) !started_r || !i_rst_n || ranks_legal);
  h_tracked :
  assert property (@(posedge i_clk) !started_r || !i_rst_n || !tracking_r || tracked_legal);
`endif
`else
  a_response_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rsp_valid |-> outstanding_r != '0);
  a_tracked_inside :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tracking_r |-> ahead_r < outstanding_r);
  a_tracked_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) track_leave |-> rsp_tag == tracked_tag_r);
  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tracking_r |-> 32'(wait_r) < JUMP_LATENCY_MAX);

  h_units :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) units_legal);
  h_build_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) build_count_legal);
  h_build_sets :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) build_sets_legal);
  h_ranks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ranks_legal);
  h_tracked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tracking_r |-> tracked_legal);
`endif

endmodule

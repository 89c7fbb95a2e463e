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

  a_response_owed :
  assert property (@(posedge i_clk) !started_r || !i_rst_n || !rsp_valid || outstanding_r != '0);
  a_tracked_inside :
  assert property (@(posedge i_clk) !started_r || !i_rst_n || !tracking_r || ahead_r < outstanding_r);
  a_tracked_order :
  assert property (@(posedge i_clk) !started_r || !i_rst_n || !track_leave || rsp_tag == tracked_tag_r);
  a_latency :
  assert property (@(posedge i_clk) !started_r || !i_rst_n || !tracking_r || 32'(wait_r) < JUMP_LATENCY_MAX);

  c_slow_response :
  cover property (@(posedge i_clk) started_r && i_rst_n && track_leave && 32'(wait_r) > 400);
`else
  a_response_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rsp_valid |-> outstanding_r != '0);
  a_tracked_inside :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tracking_r |-> ahead_r < outstanding_r);
  a_tracked_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) track_leave |-> rsp_tag == tracked_tag_r);
  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tracking_r |-> 32'(wait_r) < JUMP_LATENCY_MAX);
`endif

endmodule

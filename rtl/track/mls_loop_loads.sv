// State loads of the loop engine from their post to the lane's applied or refused report.
module mls_loop_loads
  import mls_pkg::*;
  import mls_loop_pkg::*;
#(
    parameter  int unsigned CHANNELS = 32,
    localparam int unsigned INDEX_W  = (CHANNELS > 1) ? $clog2(CHANNELS) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // POSTS
    input logic                       i_post,
    input logic         [INDEX_W-1:0] i_post_channel,
    input posted_load_t               i_post_load,
    input logic                       i_post_reacq,    // a reacquisition load from verification
    input logic                       i_clear,         // another post replaces the load in the lane
    input logic         [INDEX_W-1:0] i_clear_channel,

    // LANE REPORTS
    input logic              i_load_applied[LANES],
    input logic              i_load_refused[LANES],
    input logic [SLOT_W-1:0] i_late_slot   [LANES],

    // APPLIED-REPORT PROGRAM
    input  logic                        i_start,
    output logic                        o_pending,
    output logic                        o_run,          // second program cycle
    output chan_t                       o_run_channel,
    output logic                        o_run_reacq,
    output posted_load_t                o_run_load,
    output logic         [CHANNELS-1:0] o_posted,

    input chan_state_e i_chan_state[CHANNELS]
);

  localparam int unsigned LANE_CHANNELS = CHANNELS / LANES;

  // A served load changes nothing in the engine until its lane reports it applied, so a refused
  // load leaves the channel as it was and the re-run of its task meets the same admission.
  logic  [CHANNELS-1:0] posted_r;
  logic  [CHANNELS-1:0] reacq_r;
  logic  [CHANNELS-1:0] applied_r;
  logic  [CHANNELS-1:0] applied_set;
  logic  [CHANNELS-1:0] refused_set;
  logic  [ INDEX_W-1:0] pick;
  logic                 run_r;
  chan_t                run_channel_r;

  // REPORTS AND PICK
  always_comb begin
    applied_set = '0;
    refused_set = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (i_load_applied[lane]) begin
        applied_set[lane*LANE_CHANNELS+32'(i_late_slot[lane])] = 1'b1;
      end
      if (i_load_refused[lane]) begin
        refused_set[lane*LANE_CHANNELS+32'(i_late_slot[lane])] = 1'b1;
      end
    end
    o_pending = (applied_r != '0);
    pick = '0;
    for (int c = CHANNELS - 1; c >= 0; c--) begin
      if (applied_r[c]) begin
        pick = INDEX_W'(c);
      end
    end
  end

  mls_ram_1r1w #(
      .WORDS(CHANNELS),
      .WIDTH($bits(posted_load_t))
  ) u_posted_loads (
      .i_clk  (i_clk),
      .i_we   (i_rst_n && i_post),
      .i_waddr(i_post_channel),
      .i_wdata(i_post_load),
      .i_re   (i_rst_n && i_start),
      .i_raddr(pick),
      .o_rdata(o_run_load)
  );

  // POSTED AND APPLIED MARKS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      posted_r      <= '0;
      reacq_r       <= '0;
      applied_r     <= '0;
      run_r         <= 1'b0;
      run_channel_r <= '0;
    end else begin
      run_r <= i_start;
      if (i_start) begin
        run_channel_r <= chan_t'(pick);
      end
      posted_r <= posted_r & ~refused_set;
      applied_r <= (applied_r | (applied_set & posted_r & ~refused_set))
                 & ~(i_start ? (CHANNELS'(1) << pick) : '0);
      if (run_r) begin
        posted_r[INDEX_W'(run_channel_r)] <= 1'b0;
      end
      if (i_clear) begin
        posted_r[i_clear_channel]  <= 1'b0;
        applied_r[i_clear_channel] <= 1'b0;
      end
      if (i_post) begin
        posted_r[i_post_channel] <= 1'b1;
        reacq_r[i_post_channel]  <= i_post_reacq;
      end
    end
  end

  assign o_run         = run_r;
  assign o_run_channel = run_channel_r;
  assign o_run_reacq   = reacq_r[INDEX_W'(run_channel_r)];
  assign o_posted      = posted_r;

`ifndef SYNTHESIS
  property p_start_pending;
    @(posedge i_clk) disable iff (!i_rst_n) i_start |-> o_pending && !run_r;
  endproperty
  a_start_pending :
  assert property (p_start_pending);

  // A refused load leaves its channel in the state it had when the load was posted.
  chan_state_e posted_state_r[CHANNELS];

  always_ff @(posedge i_clk) begin
    if (i_post) begin
      posted_state_r[i_post_channel] <= i_chan_state[i_post_channel];
    end
  end

  for (genvar c = 0; c < CHANNELS; c++) begin : g_refused_check
    property p_refused_load_keeps_state;
      @(posedge i_clk) disable iff (!i_rst_n)
        (refused_set[c] && posted_r[c]) |-> (i_chan_state[c] == posted_state_r[c]);
    endproperty
    a_refused_load_keeps_state :
    assert property (p_refused_load_keeps_state);
  end
`endif

endmodule

// Snapshot schedule, double-buffered snapshot store and measurement record former.
module mls_snapshot
  import mls_pkg::*;
#(
    parameter int unsigned CHANNELS = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    // FRAME
    input  logic          i_frame_last,
    input  stime_t        i_time_next,
    input  logic          i_snap_enable,
    input  stime_t        i_snap_epoch,
    input  logic   [31:0] i_snap_period,
    output logic          o_snap,

    // LANE WRITES
    input logic  i_snap_wr_valid[LANES],
    input snap_t i_snap_wr      [LANES],

    // MEASUREMENT RECORDS
    output logic      o_meas_valid,
    input  logic      i_meas_ready,
    output meas_rec_t o_meas,

    // DROPS
    output logic        o_drop,
    output logic [31:0] o_drop_number,
    output logic [31:0] o_snap_drops
);

  localparam int unsigned LANE_CHANNELS = CHANNELS / LANES;
  localparam int unsigned BUFFERS = 2;
  localparam int unsigned STORE_WORDS = BUFFERS * SLOTS;
  localparam int unsigned STORE_ADDR_W = $clog2(STORE_WORDS);
  localparam int unsigned SNAP_W = $bits(snap_t);
  localparam int unsigned COUNT_W = CHAN_W + 1;

  // SCHEDULE STATE
  stime_t                       next_snap_r;
  logic                         match_r;
  logic                         snap_r;
  logic      [            31:0] number_r;
  logic      [            31:0] drops_r;
  logic                         drop_r;
  logic      [            31:0] drop_number_r;
  logic                         busy;
  logic                         accept;

  // BUFFER STATE
  logic                         collect_buf_r;
  logic                         drain_buf_r;
  logic                         draining_r;
  logic      [MAX_CHANNELS-1:0] written_r      [BUFFERS];
  stime_t                       buf_time_r     [BUFFERS];
  logic      [            31:0] buf_number_r   [BUFFERS];

  // STORE PORTS
  logic                         store_we       [  LANES];
  logic      [STORE_ADDR_W-1:0] store_waddr    [  LANES];
  logic                         store_re       [  LANES];
  logic      [STORE_ADDR_W-1:0] store_raddr;
  logic      [      SNAP_W-1:0] store_rdata    [  LANES];

  // DRAIN STATE
  logic      [     COUNT_W-1:0] drain_chan_r;
  logic                         drain_lane;
  logic      [      SLOT_W-1:0] drain_slot;
  logic                         drain_written;
  logic                         drain_step;
  logic                         read_issue;
  logic                         read_pending_r;
  logic                         read_lane_r;
  chan_t                        read_chan_r;
  snap_t                        read_entry;
  logic                         meas_valid_r;
  meas_rec_t                    meas_r;
  meas_rec_t                    meas_nxt;

  // SCHEDULE
  // The comparison is registered one frame cycle ahead of its use, since the
  // next sample time is stable for the whole frame.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_snap_r <= '0;
      match_r     <= 1'b0;
    end else begin
      match_r <= i_snap_enable && (i_time_next == next_snap_r);
      if (!i_snap_enable) begin
        next_snap_r <= i_snap_epoch;
      end else if (i_frame_last && match_r) begin
        next_snap_r <= next_snap_r + stime_t'(i_snap_period);
      end
    end
  end

  assign busy   = snap_r || draining_r || read_pending_r || meas_valid_r;
  assign accept = i_frame_last && match_r && !busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snap_r        <= 1'b0;
      number_r      <= '0;
      drops_r       <= '0;
      drop_r        <= 1'b0;
      drop_number_r <= '0;
      collect_buf_r <= 1'b0;
    end else begin
      drop_r <= 1'b0;
      if (i_frame_last) begin
        snap_r <= accept;
        if (match_r) begin
          number_r <= number_r + 32'd1;
        end
        if (match_r && busy) begin
          drops_r       <= drops_r + 32'd1;
          drop_r        <= 1'b1;
          drop_number_r <= number_r;
        end
        if (snap_r) begin
          collect_buf_r <= !collect_buf_r;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      buf_time_r[collect_buf_r]   <= i_time_next;
      buf_number_r[collect_buf_r] <= number_r;
    end
  end

  assign o_snap        = snap_r;
  assign o_drop        = drop_r;
  assign o_drop_number = drop_number_r;
  assign o_snap_drops  = drops_r;

  // COLLECT
  for (genvar lane = 0; lane < LANES; lane++) begin : g_store
    logic [SLOT_W-1:0] write_slot;

    assign write_slot        = SLOT_W'(i_snap_wr[lane].channel - chan_t'(lane * LANE_CHANNELS));
    assign store_we[lane]    = snap_r && i_snap_wr_valid[lane];
    assign store_waddr[lane] = {collect_buf_r, write_slot};
    assign store_re[lane]    = read_issue && (drain_lane == 1'(lane));

    mls_ram_1r1w #(
        .WORDS(STORE_WORDS),
        .WIDTH(SNAP_W)
    ) u_store (
        .i_clk  (i_clk),
        .i_we   (store_we[lane]),
        .i_waddr(store_waddr[lane]),
        .i_wdata(i_snap_wr[lane]),
        .i_re   (store_re[lane]),
        .i_raddr(store_raddr),
        .o_rdata(store_rdata[lane])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int buffer = 0; buffer < BUFFERS; buffer++) begin
        written_r[buffer] <= '0;
      end
    end else begin
      if (accept) begin
        written_r[collect_buf_r] <= '0;
      end
      for (int lane = 0; lane < LANES; lane++) begin
        if (store_we[lane]) begin
          written_r[collect_buf_r][i_snap_wr[lane].channel] <= 1'b1;
        end
      end
    end
  end

  // DRAIN
  assign drain_lane = (drain_chan_r >= COUNT_W'(LANE_CHANNELS));
  assign drain_slot    = drain_lane ? SLOT_W'(drain_chan_r - COUNT_W'(LANE_CHANNELS))
                                    : SLOT_W'(drain_chan_r);
  assign drain_written = written_r[drain_buf_r][drain_chan_r[CHAN_W-1:0]];
  assign drain_step    = draining_r && !read_pending_r
                      && (!drain_written || !meas_valid_r || i_meas_ready);
  assign read_issue = drain_step && drain_written;
  assign store_raddr = {drain_buf_r, drain_slot};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      draining_r     <= 1'b0;
      drain_buf_r    <= 1'b0;
      drain_chan_r   <= '0;
      read_pending_r <= 1'b0;
      read_lane_r    <= 1'b0;
      read_chan_r    <= '0;
    end else begin
      read_pending_r <= read_issue;
      if (read_issue) begin
        read_lane_r <= drain_lane;
        read_chan_r <= drain_chan_r[CHAN_W-1:0];
      end

      if (i_frame_last && snap_r) begin
        draining_r   <= 1'b1;
        drain_buf_r  <= collect_buf_r;
        drain_chan_r <= '0;
      end else if (drain_step) begin
        if (drain_chan_r == COUNT_W'(CHANNELS - 1)) begin
          draining_r <= 1'b0;
        end
        drain_chan_r <= drain_chan_r + COUNT_W'(1);
      end
    end
  end

  // RECORD FORMER
  assign read_entry = store_rdata[read_lane_r];

  always_comb begin
    meas_nxt = '0;
    meas_nxt[0][7:0] = REC_MEAS;
    meas_nxt[0][15:8] = 8'(read_chan_r);
    meas_nxt[0][18:16] = read_entry.status.state;
    meas_nxt[0][24]        = (read_entry.status.state == ST_TRACK)
                          && !read_entry.last_dump_bad
                          && !read_entry.band_slip;
    meas_nxt[0][25] = read_entry.discontinuous;
    meas_nxt[0][26] = read_entry.status.sync;
    meas_nxt[0][27] = read_entry.status.slip;
    meas_nxt[0][63:32] = buf_number_r[drain_buf_r];
    meas_nxt[1] = buf_time_r[drain_buf_r];
    meas_nxt[2][15:0] = read_entry.chip_frac;
    meas_nxt[2][29:16] = read_entry.chip;
    meas_nxt[2][47:32] = read_entry.epoch;
    meas_nxt[3][15:0] = read_entry.carr_frac;
    meas_nxt[3][47:16] = read_entry.carr_cycles;
    meas_nxt[4][31:0] = read_entry.carr_rate;
    meas_nxt[4][63:32] = read_entry.code_rate;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      meas_valid_r <= 1'b0;
    end else if (read_pending_r) begin
      meas_valid_r <= 1'b1;
    end else if (i_meas_ready) begin
      meas_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_pending_r) begin
      meas_r <= meas_nxt;
    end
  end

  // The channel number is known from the drain counter.
  logic unused_entry_channel;
  assign unused_entry_channel = ^read_entry.channel;

  assign o_meas_valid         = meas_valid_r;
  assign o_meas               = meas_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (CHANNELS % LANES == 0 && LANE_CHANNELS <= SLOTS)
    else $fatal(1, "CHANNELS must be even and at most 32");
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_check
    property p_write_in_snap_frame;
      @(posedge i_clk) disable iff (!i_rst_n) i_snap_wr_valid[lane] |-> snap_r;
    endproperty
    a_write_in_snap_frame :
    assert property (p_write_in_snap_frame);

    property p_write_own_channel;
      @(posedge i_clk) disable iff (!i_rst_n)
        i_snap_wr_valid[lane]
        |-> 32'(chan_t'(i_snap_wr[lane].channel - chan_t'(lane * LANE_CHANNELS))) < LANE_CHANNELS;
    endproperty
    a_write_own_channel :
    assert property (p_write_own_channel);
  end

  property p_meas_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
      o_meas_valid && !i_meas_ready |=> o_meas_valid && $stable(
        o_meas
    );
  endproperty
  a_meas_stable :
  assert property (p_meas_stable);

  property p_read_lands_free;
    @(posedge i_clk) disable iff (!i_rst_n) read_issue |-> !meas_valid_r || i_meas_ready;
  endproperty
  a_read_lands_free :
  assert property (p_read_lands_free);

  property p_no_drain_while_collecting;
    @(posedge i_clk) disable iff (!i_rst_n) snap_r |-> !draining_r;
  endproperty
  a_no_drain_while_collecting :
  assert property (p_no_drain_while_collecting);
`endif

endmodule

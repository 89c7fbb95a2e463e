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
  localparam int unsigned OUT_DEPTH = 2;  // record register and skid
  localparam int unsigned OUT_COUNT_W = 2;
  localparam logic [SLOT_W-1:0] LAST_SLOT = SLOT_W'(LANE_CHANNELS - 1);
  localparam int unsigned TIME_HALF = TIME_W / 2;

  // SCHEDULE STATE
  stime_t                       next_snap_r;
  logic                         carry_r;
  logic      [     TIME_HALF:0] period_sum;
  logic                         match_r;
  logic                         snap_r;
  logic      [            31:0] number_r;
  logic      [            31:0] drops_r;
  logic                         drop_r;
  logic      [            31:0] drop_number_r;
  logic                         half_free;
  logic                         accept;

  // HALF STATE
  logic                         next_buf_r;
  logic                         write_buf_r;
  logic                         drain_buf_r;

  logic      [     BUFFERS-1:0] occupied_r;
  logic      [     BUFFERS-1:0] collected_r;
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
  logic                         drain_lane_r;
  logic      [      SLOT_W-1:0] drain_slot_r;
  chan_t                        drain_chan;
  logic                         drain_last;
  logic                         read_issue;
  logic                         read_pending_r;
  logic                         read_lane_r;
  chan_t                        read_chan_r;
  logic                         read_buf_r;
  logic                         read_written_r;
  logic                         read_last_r;
  snap_t                        read_entry;
  meas_rec_t                    meas_nxt;

  // OUTPUT STAGE
  logic                         meas_valid_r;
  meas_rec_t                    meas_r;
  logic                         meas_last_r;
  logic                         meas_buf_r;
  logic                         skid_valid_r;
  meas_rec_t                    skid_r;
  logic                         skid_last_r;
  logic                         skid_buf_r;
  logic                         meas_pop;
  logic                         head_free;
  logic      [ OUT_COUNT_W-1:0] out_owed;
  logic                         half_done;

  // SCHEDULE
  // The comparison is registered one frame cycle ahead of its use, since the
  // next sample time is stable for the whole frame. The period is added to the
  // low half in the last frame cycle and its carry to the high half in the
  // cycle after. The match taken in between is never used, because only the
  // last frame cycle reads it.
  assign period_sum = {1'b0, next_snap_r[TIME_HALF-1:0]} + (TIME_HALF + 1)'(i_snap_period);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_snap_r <= '0;
      carry_r     <= 1'b0;
      match_r     <= 1'b0;
    end else begin
      match_r <= i_snap_enable && (i_time_next == next_snap_r);
      carry_r <= 1'b0;
      if (!i_snap_enable) begin
        next_snap_r <= i_snap_epoch;
      end else begin
        if (i_frame_last && match_r) begin
          next_snap_r[TIME_HALF-1:0] <= period_sum[TIME_HALF-1:0];
          carry_r                    <= period_sum[TIME_HALF];
        end
        if (carry_r) begin
          next_snap_r[TIME_W-1:TIME_HALF] <= next_snap_r[TIME_W-1:TIME_HALF] + 1'b1;
        end
      end
    end
  end

  // Halves are taken in turn and drained in turn. When the next half in turn
  // is still occupied, the other one holds a newer snapshot and is occupied
  // too, so checking one half is enough.
  assign half_free = !occupied_r[next_buf_r];
  assign accept    = i_frame_last && match_r && half_free;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snap_r        <= 1'b0;
      number_r      <= '0;
      drops_r       <= '0;
      drop_r        <= 1'b0;
      drop_number_r <= '0;
      next_buf_r    <= 1'b0;
      write_buf_r   <= 1'b0;
    end else begin
      drop_r <= 1'b0;
      if (i_frame_last) begin
        snap_r <= accept;
        if (match_r) begin
          number_r <= number_r + 32'd1;
        end
        if (match_r && !half_free) begin
          drops_r       <= drops_r + 32'd1;
          drop_r        <= 1'b1;
          drop_number_r <= number_r;
        end
      end
      if (accept) begin
        next_buf_r  <= !next_buf_r;
        write_buf_r <= next_buf_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      buf_time_r[next_buf_r]   <= i_time_next;
      buf_number_r[next_buf_r] <= number_r;
    end
  end

  assign o_snap        = snap_r;
  assign o_drop        = drop_r;
  assign o_drop_number = drop_number_r;
  assign o_snap_drops  = drops_r;

  // HALF OCCUPANCY
  assign half_done     = meas_pop && meas_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      occupied_r  <= '0;
      collected_r <= '0;
    end else begin
      for (int buffer = 0; buffer < BUFFERS; buffer++) begin
        if (accept && (next_buf_r == 1'(buffer))) begin
          occupied_r[buffer] <= 1'b1;
        end else if (half_done && (meas_buf_r == 1'(buffer))) begin
          occupied_r[buffer] <= 1'b0;
        end

        if (i_frame_last && snap_r && (write_buf_r == 1'(buffer))) begin
          collected_r[buffer] <= 1'b1;
        end else if (read_issue && drain_last && (drain_buf_r == 1'(buffer))) begin
          collected_r[buffer] <= 1'b0;
        end
      end
    end
  end

  // COLLECT
  for (genvar lane = 0; lane < LANES; lane++) begin : g_store
    logic [SLOT_W-1:0] write_slot;

    assign write_slot        = SLOT_W'(i_snap_wr[lane].channel - chan_t'(lane * LANE_CHANNELS));
    assign store_we[lane]    = snap_r && i_snap_wr_valid[lane];
    assign store_waddr[lane] = {write_buf_r, write_slot};
    assign store_re[lane]    = read_issue && (drain_lane_r == 1'(lane));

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

  // The written flags are kept in flops rather than in the store, because an
  // accepted snapshot clears a whole half in one cycle and the store words
  // hold no reset. The accepted half is never the one being written, so
  // clearing its flags cannot collide with a lane write.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int buffer = 0; buffer < BUFFERS; buffer++) begin
        written_r[buffer] <= '0;
      end
    end else begin
      if (accept) begin
        written_r[next_buf_r] <= '0;
      end
      for (int lane = 0; lane < LANES; lane++) begin
        if (store_we[lane]) begin
          written_r[write_buf_r][i_snap_wr[lane].channel] <= 1'b1;
        end
      end
    end
  end

  // DRAIN
  // A read is issued only when the record it returns has a place in the
  // output stage, counting the read already in flight.
  assign drain_chan = chan_t'(drain_lane_r ? LANE_CHANNELS : 0) + chan_t'(drain_slot_r);
  assign drain_last = drain_lane_r && (drain_slot_r == LAST_SLOT);
  assign meas_pop = meas_valid_r && i_meas_ready;
  assign out_owed    = OUT_COUNT_W'(meas_valid_r) + OUT_COUNT_W'(skid_valid_r)
                     + OUT_COUNT_W'(read_pending_r) - OUT_COUNT_W'(meas_pop);
  assign read_issue = collected_r[drain_buf_r] && (out_owed < OUT_COUNT_W'(OUT_DEPTH));
  assign store_raddr = {drain_buf_r, drain_slot_r};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_buf_r    <= 1'b0;
      drain_lane_r   <= 1'b0;
      drain_slot_r   <= '0;
      read_pending_r <= 1'b0;
    end else begin
      read_pending_r <= read_issue;
      if (read_issue) begin
        if (drain_last) begin
          drain_buf_r  <= !drain_buf_r;
          drain_lane_r <= 1'b0;
          drain_slot_r <= '0;
        end else if (drain_slot_r == LAST_SLOT) begin
          drain_lane_r <= 1'b1;
          drain_slot_r <= '0;
        end else begin
          drain_slot_r <= drain_slot_r + SLOT_W'(1);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_issue) begin
      read_lane_r    <= drain_lane_r;
      read_chan_r    <= drain_chan;
      read_buf_r     <= drain_buf_r;
      read_written_r <= written_r[drain_buf_r][drain_chan];
      read_last_r    <= drain_last;
    end
  end

  // RECORD FORMER
  // A channel its lane did not write, or one that is IDLE, gives a record
  // with the header only, so that stale store words never reach the ring.
  assign read_entry = store_rdata[read_lane_r];

  always_comb begin
    meas_nxt = '0;
    meas_nxt[0][7:0] = REC_MEAS;
    meas_nxt[0][15:8] = 8'(read_chan_r);
    meas_nxt[0][63:32] = buf_number_r[read_buf_r];
    meas_nxt[1] = buf_time_r[read_buf_r];
    if (read_written_r && (read_entry.status.state != ST_IDLE)) begin
      meas_nxt[0][18:16] = read_entry.status.state;
      meas_nxt[0][24]    = (read_entry.status.state == ST_TRACK)
                        && !read_entry.last_dump_bad
                        && !read_entry.band_slip;
      meas_nxt[0][25] = read_entry.discontinuous;
      meas_nxt[0][26] = read_entry.status.sync;
      meas_nxt[0][27] = read_entry.status.slip;  // the lane's slip mark
      meas_nxt[2][15:0] = read_entry.chip_frac;
      meas_nxt[2][30:16] = read_entry.chip;
      meas_nxt[2][47:32] = read_entry.epoch;
      meas_nxt[3][15:0] = read_entry.carr_frac;
      meas_nxt[3][47:16] = read_entry.carr_cycles;
      meas_nxt[4][31:0] = read_entry.carr_rate;
      meas_nxt[4][63:32] = read_entry.code_rate;
    end
  end

  // OUTPUT STAGE
  // The skid register only fills when a read lands while the record
  // register is held, and it empties first.
  assign head_free = !meas_valid_r || i_meas_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      meas_valid_r <= 1'b0;
      skid_valid_r <= 1'b0;
    end else begin
      if (head_free) begin
        meas_valid_r <= skid_valid_r || read_pending_r;
        skid_valid_r <= skid_valid_r && read_pending_r;
      end else if (read_pending_r) begin
        skid_valid_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (head_free) begin
      if (skid_valid_r) begin
        meas_r      <= skid_r;
        meas_last_r <= skid_last_r;
        meas_buf_r  <= skid_buf_r;
      end else if (read_pending_r) begin
        meas_r      <= meas_nxt;
        meas_last_r <= read_last_r;
        meas_buf_r  <= read_buf_r;
      end
    end
    if (read_pending_r && (skid_valid_r || !head_free)) begin
      skid_r      <= meas_nxt;
      skid_last_r <= read_last_r;
      skid_buf_r  <= read_buf_r;
    end
  end

  // The channel number is known from the drain counters.
  logic unused_entry_channel;
  assign unused_entry_channel = ^read_entry.channel;

  assign o_meas_valid         = meas_valid_r;
  assign o_meas               = meas_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (CHANNELS % LANES == 0 && LANE_CHANNELS <= SLOTS)
    else $fatal(1, "CHANNELS must be even and at most 32");
    assert (TIME_HALF >= 32)
    else $fatal(1, "the snapshot period must fit the low half of the time");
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

  property p_carry_not_last;
    @(posedge i_clk) disable iff (!i_rst_n) carry_r |-> !i_frame_last;
  endproperty
  a_carry_not_last :
  assert property (p_carry_not_last);

  property p_skid_lands_free;
    @(posedge i_clk) disable iff (!i_rst_n) read_pending_r && skid_valid_r |-> head_free;
  endproperty
  a_skid_lands_free :
  assert property (p_skid_lands_free);

  property p_collect_half_held;
    @(posedge i_clk) disable iff (!i_rst_n) snap_r |-> occupied_r[write_buf_r];
  endproperty
  a_collect_half_held :
  assert property (p_collect_half_held);

  property p_drain_not_collecting;
    @(posedge i_clk) disable iff (!i_rst_n) read_issue && snap_r |-> (drain_buf_r != write_buf_r);
  endproperty
  a_drain_not_collecting :
  assert property (p_drain_not_collecting);

  property p_drain_half_held;
    @(posedge i_clk) disable iff (!i_rst_n) read_issue |-> occupied_r[drain_buf_r];
  endproperty
  a_drain_half_held :
  assert property (p_drain_half_held);

  // Snapshot order: a half's records leave together, and the halves leave in
  // turn.
  logic order_seen_r;
  logic order_buf_r;
  logic order_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      order_seen_r <= 1'b0;
    end else if (meas_pop) begin
      order_seen_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (meas_pop) begin
      order_buf_r  <= meas_buf_r;
      order_last_r <= meas_last_r;
    end
  end

  property p_records_in_order;
    @(posedge i_clk) disable iff (!i_rst_n)
      meas_pop && order_seen_r |-> (meas_buf_r == (order_buf_r ^ order_last_r));
  endproperty
  a_records_in_order :
  assert property (p_records_in_order);
`endif

endmodule

// Frame timer, sample time and per-band FIFO priming, popping and slip handling.
module mls_timebase
  import mls_pkg::*;
#(
    parameter  int unsigned CHANNELS = 32,
    localparam int unsigned FILL_W   = $clog2(FIFO_DEPTH) + 1
) (
    input logic     i_clk,
    input logic     i_rst_n,
    input glb_cfg_t i_glb_cfg,

    // FRONT-END PORTS
    input  logic         [FILL_W-1:0] i_fe_fill    [2],
    input  band_sample_t              i_fe_sample  [2],
    input  logic                      i_fe_overflow[2],
    input  logic                      i_fe_down    [2],
    output logic                      o_fe_pop     [2],

    // SAMPLE STREAM
    output logic                       o_tick,
    output logic         [FRAME_W-1:0] o_frame_cycle,
    output logic         [FRAME_W-1:0] o_frame_next,
    output sample_pair_t               o_sample,
    output stime_t                     o_time,
    output stime_t                     o_time_next,
    output logic                       o_snap,

    // SNAPSHOTS AND MEASUREMENTS
    input  logic      i_snap_wr_valid[LANES],
    input  snap_t     i_snap_wr      [LANES],
    output logic      o_meas_valid,
    input  logic      i_meas_ready,
    output meas_rec_t o_meas,

    // EVENTS
    output logic   o_event_valid,
    input  logic   i_event_ready,
    output event_t o_event,

    // STATUS
    output logic   [31:0] o_slip_count[2],
    output logic   [ 1:0] o_primed,
    output stime_t        o_gap_end   [2],
    output logic          o_band_slip [2],
    output logic   [31:0] o_snap_drops
);

  localparam int unsigned BANDS = 2;
  localparam int unsigned SOURCES = 5;
  localparam int unsigned SRC_SLIP = 0;  // one per band
  localparam int unsigned SRC_DOWN = 2;  // one per band
  localparam int unsigned SRC_SNAP_DROP = 4;
  localparam logic [FILL_W-1:0] PRIME_FILL = FILL_W'(FIFO_PRIME);
  localparam logic [31:0] SLIP_UNDERFLOW = 32'd0;
  localparam logic [31:0] SLIP_OVERFLOW = 32'd1;
  localparam int unsigned TIME_LOW_W = TIME_W / 2;
  localparam int unsigned FIFO_ADDR_W = $clog2(FIFO_DEPTH);
  localparam int unsigned MISS_W = 5;
  localparam int unsigned QUIET_W = 6;
  // The first missing sample is counted at the 34th quiet cycle, past one and
  // a half sample periods, and each further one a sample period later.
  localparam logic [QUIET_W-1:0] QUIET_LAST = QUIET_W'(33);
  localparam logic [QUIET_W-1:0] QUIET_AGAIN = QUIET_W'(34 - FRAME_CYCLES);

  // FRAME AND TIME
  logic         [FRAME_W-1:0] frame_r;
  logic         [FRAME_W-1:0] frame_nxt;
  logic                       frame_last_r;
  logic                       tick_r;
  stime_t                     time_r;
  stime_t                     time_next_r;
  logic                       time_carry_r;  // low half of time_r is all ones

  // BAND STATE
  band_state_e                state_r                                         [  BANDS];
  band_state_e                state_nxt                                       [  BANDS];
  logic                       band_on                                         [  BANDS];
  logic                       fill_empty                                      [  BANDS];
  logic                       ovf_pending_r                                   [  BANDS];
  logic                       ovf_seen                                        [  BANDS];
  logic                       deliver                                         [  BANDS];
  logic                       slip                                            [  BANDS];
  logic                       slip_overflow                                   [  BANDS];
  logic                       went_down                                       [  BANDS];
  logic                       down_r                                          [  BANDS];
  logic                       down_due_r                                      [  BANDS];
  band_sample_t               sample_r                                        [  BANDS];
  band_sample_t               sample_nxt                                      [  BANDS];
  logic                       prev_bad_r                                      [  BANDS];
  stime_t                     gap_end_r                                       [  BANDS];
  logic         [       31:0] slip_count_r                                    [  BANDS];
  logic                       band_slip_r                                     [  BANDS];

  // STALL WATCH
  logic                       watch_ok                                        [  BANDS];
  logic                       stall_due                                       [  BANDS];
  logic                       stall_first                                     [  BANDS];
  logic                       count_due                                       [  BANDS];
  logic                       count_lost                                      [  BANDS];
  logic                       head_lost                                       [  BANDS];
  logic                       insert                                          [  BANDS];
  logic                       take                                            [  BANDS];

  // EVENTS
  logic                       fire                                            [SOURCES];
  logic         [       31:0] fire_arg                                        [SOURCES];
  stime_t                     fire_time                                       [SOURCES];
  logic                       pend_valid_r                                    [SOURCES];
  logic         [       31:0] pend_arg_r                                      [SOURCES];
  stime_t                     pend_time_r                                     [SOURCES];
  logic                       pick                                            [SOURCES];
  logic                       slot_free                                       [SOURCES];
  logic                       out_free;
  logic                       event_valid_r;
  event_t                     event_r;
  event_t                     event_nxt;
  logic                       event_load;
  logic         [       15:0] drops_low_r;
  logic         [       15:0] drops_high_r;
  logic                       drops_carry_r;
  logic         [       16:0] drops_low_sum;
  logic         [       15:0] drops_high_sum;
  logic         [       31:0] drop_total;
  logic         [SOURCES-1:0] dropped_r;
  logic                       count_rst_n_r;

  // SNAPSHOT
  logic                       snap_drop;
  logic         [       31:0] snap_drop_number;

  // FRAME COUNTER
  // The last-cycle strobe and the tick are decoded a cycle early and held in
  // flops, because both fan out to every band, the snapshot and the time.
  assign frame_nxt = frame_last_r ? '0 : frame_r + FRAME_W'(1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_r      <= '0;
      frame_last_r <= 1'b0;
      tick_r       <= 1'b1;
    end else begin
      frame_last_r <= (frame_r == FRAME_W'(FRAME_CYCLES - 2));
      tick_r       <= frame_last_r;
      frame_r      <= frame_nxt;
    end
  end

  // The increment is split in two halves with a registered carry, so the next
  // time settles two cycles after the time steps. It is only read from the
  // third frame cycle on.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      time_r       <= '0;
      time_next_r  <= stime_t'(1);
      time_carry_r <= 1'b0;
    end else begin
      time_carry_r <= &time_r[TIME_LOW_W-1:0];
      time_next_r[TIME_LOW_W-1:0] <= time_r[TIME_LOW_W-1:0] + TIME_LOW_W'(1);
      time_next_r[TIME_W-1:TIME_LOW_W] <= time_r[TIME_W-1:TIME_LOW_W]
                                          + (TIME_W - TIME_LOW_W)'(time_carry_r);
      if (frame_last_r) begin
        time_r <= time_next_r;
      end
    end
  end

  assign o_tick        = tick_r;
  assign o_frame_cycle = frame_r;
  assign o_frame_next  = frame_nxt;
  assign o_time        = time_r;
  assign o_time_next   = time_next_r;

  // BAND CONTROL
  always_comb begin
    for (int band = 0; band < BANDS; band++) begin
      band_on[band]       = i_glb_cfg.band_enable[band] && !i_fe_down[band];
      fill_empty[band]    = (i_fe_fill[band] == '0);
      ovf_seen[band]      = ovf_pending_r[band] || i_fe_overflow[band];
      state_nxt[band]     = state_r[band];
      o_fe_pop[band]      = 1'b0;
      deliver[band]       = 1'b0;
      slip[band]          = 1'b0;
      slip_overflow[band] = 1'b0;
      insert[band]        = 1'b0;
      take[band]          = 1'b0;

      if (!band_on[band]) begin
        // Drain whatever a disabled band left behind so that it primes afresh.
        state_nxt[band] = BAND_OFF;
        o_fe_pop[band]  = !fill_empty[band];
      end else begin
        unique case (state_r[band])
          BAND_OFF: begin
            state_nxt[band] = BAND_PRIME;
          end
          BAND_PRIME: begin
            if (i_fe_fill[band] >= PRIME_FILL) begin
              state_nxt[band] = BAND_RUN;
            end
          end
          BAND_RUN: begin
            if (frame_last_r) begin
              if (ovf_seen[band]) begin
                state_nxt[band]     = BAND_TRIM;
                slip[band]          = 1'b1;
                slip_overflow[band] = 1'b1;
              end else if (fill_empty[band] && count_due[band] && !count_lost[band]) begin
                insert[band] = 1'b1;
                take[band]   = 1'b1;
                slip[band]   = stall_first[band];
              end else if (fill_empty[band]) begin
                state_nxt[band] = BAND_PRIME;
                slip[band]      = 1'b1;
              end else if (head_lost[band]) begin
                state_nxt[band] = BAND_FLUSH;
                slip[band]      = 1'b1;
              end else if (stall_due[band]) begin
                insert[band] = 1'b1;
                slip[band]   = stall_first[band];
              end else begin
                o_fe_pop[band] = 1'b1;
                deliver[band]  = 1'b1;
              end
            end
          end
          BAND_TRIM: begin
            if (i_fe_fill[band] > PRIME_FILL) begin
              o_fe_pop[band] = !frame_last_r;
            end else begin
              state_nxt[band] = BAND_RUN;
            end
          end
          // A pop in the last frame cycle is a delivery for the port, so the
          // discards skip that cycle.
          BAND_FLUSH: begin
            if (!fill_empty[band]) begin
              o_fe_pop[band] = !frame_last_r;
            end else begin
              state_nxt[band] = BAND_PRIME;
            end
          end
          default: begin
            state_nxt[band] = BAND_OFF;
          end
        endcase
      end

      sample_nxt[band] = '{i: '0, q: '0, bad: 1'b1};
      if (deliver[band]) begin
        sample_nxt[band] = i_fe_sample[band];
      end

      went_down[band] = i_fe_down[band] && !down_r[band] && i_glb_cfg.band_enable[band];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int band = 0; band < BANDS; band++) begin
        state_r[band]       <= BAND_OFF;
        ovf_pending_r[band] <= 1'b0;
        down_r[band]        <= 1'b1;
        down_due_r[band]    <= 1'b0;
        sample_r[band]      <= '{i: '0, q: '0, bad: 1'b1};
        prev_bad_r[band]    <= 1'b1;
        gap_end_r[band]     <= '0;
        slip_count_r[band]  <= '0;
        band_slip_r[band]   <= 1'b0;
      end
    end else begin
      for (int band = 0; band < BANDS; band++) begin
        state_r[band] <= state_nxt[band];
        down_r[band]  <= i_fe_down[band];

        if (frame_last_r) begin
          down_due_r[band] <= 1'b0;
        end else if (went_down[band]) begin
          down_due_r[band] <= 1'b1;
        end

        if (frame_last_r) begin
          ovf_pending_r[band] <= 1'b0;
          sample_r[band]      <= sample_nxt[band];
          prev_bad_r[band]    <= sample_nxt[band].bad;
          band_slip_r[band]   <= slip[band];
          if (prev_bad_r[band] && !sample_nxt[band].bad) begin
            gap_end_r[band] <= time_next_r;
          end
        end else if (i_fe_overflow[band]) begin
          ovf_pending_r[band] <= 1'b1;
        end

        if (slip[band]) begin
          slip_count_r[band] <= slip_count_r[band] + 32'd1;
        end
      end
    end
  end

  assign o_sample.l1 = sample_r[BAND_L1];
  assign o_sample.l2 = sample_r[BAND_L2];

  for (genvar band = 0; band < BANDS; band++) begin : g_status
    assign o_primed[band]     = (state_r[band] == BAND_RUN) || (state_r[band] == BAND_TRIM);
    assign o_slip_count[band] = slip_count_r[band];
    assign o_gap_end[band]    = gap_end_r[band];
    assign o_band_slip[band]  = band_slip_r[band];
  end

  // STALL WATCH
  // Each band watches its write pointer through the fill, because the pointer
  // itself stays inside the port. A fill above what the last pops left is an
  // arrival. Missing samples counted while the pointer is still go with the
  // entry that ends the stop, in a side table indexed like the FIFO, and are
  // delivered as bad samples ahead of it. A stop that outlasts the FIFO takes
  // its bad samples straight from the count at the empty ticks, so the entry
  // carries only what is left. A stop whose count would pass the width is
  // lost: the count holds at its top and the entry that ends the stop takes
  // a lost mark, which turns the stop into an underflow.
  for (genvar band = 0; band < BANDS; band++) begin : g_stall
    logic [     FILL_W-1:0] fill_expect_r;  // fill if the pointer does not move
    logic [FIFO_ADDR_W-1:0] head_r;  // slot of the entry at the head
    logic [FIFO_ADDR_W-1:0] next_slot_r;  // slot of the next entry to arrive
    logic                   arrive;
    logic                   move;
    logic                   activity;
    logic                   miss;
    logic                   armed_r;
    logic [    QUIET_W-1:0] quiet_r;
    logic [     MISS_W-1:0] missing_r;
    logic                   lost_r;
    logic [     MISS_W-1:0] owed_r                                              [FIFO_DEPTH];
    logic                   owed_lost_r                                         [FIFO_DEPTH];
    logic [     MISS_W-1:0] head_owed;
    logic [     MISS_W-1:0] arrive_owed;
    logic                   arrive_lost;
    logic                   missing_full;
    logic                   inserting_r;

    assign watch_ok[band] = i_glb_cfg.band_enable[band] && !i_fe_down[band] && o_primed[band];
    assign arrive = (i_fe_fill[band] != fill_expect_r);
    assign move = watch_ok[band] && arrive;
    assign activity = move || i_fe_overflow[band];
    assign miss = watch_ok[band] && armed_r && !activity && (quiet_r == QUIET_LAST);

    // The count still stands in the cycle after an underflow, when the band
    // is already unprimed, so an entry seen then must not take it.
    assign arrive_owed = watch_ok[band] ? missing_r : '0;
    assign arrive_lost = watch_ok[band] && lost_r;

    // An entry that arrives into an empty FIFO is at the head in the same
    // cycle, before its count is in the table.
    assign head_owed = (fill_expect_r == '0) ? arrive_owed : owed_r[head_r];
    assign head_lost[band] = (fill_expect_r == '0) ? arrive_lost : owed_lost_r[head_r];
    assign stall_due[band] = (head_owed != '0);
    assign stall_first[band] = !inserting_r;
    assign count_due[band] = watch_ok[band] && armed_r && (missing_r != '0);
    assign count_lost[band] = lost_r;
    assign missing_full = (missing_r == '1);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        fill_expect_r <= '0;
        head_r        <= '0;
        next_slot_r   <= '0;
        armed_r       <= 1'b0;
        quiet_r       <= '0;
        missing_r     <= '0;
        lost_r        <= 1'b0;
        inserting_r   <= 1'b0;
      end else begin
        fill_expect_r <= i_fe_fill[band] - FILL_W'(o_fe_pop[band]);
        head_r        <= head_r + FIFO_ADDR_W'(o_fe_pop[band]);
        next_slot_r   <= head_r + i_fe_fill[band][FIFO_ADDR_W-1:0];

        if (!watch_ok[band]) begin
          armed_r <= 1'b0;
        end else if (move) begin
          armed_r <= 1'b1;
        end

        if (!watch_ok[band] || !armed_r || activity) begin
          quiet_r <= '0;
        end else if (quiet_r == QUIET_LAST) begin
          quiet_r <= QUIET_AGAIN;
        end else begin
          quiet_r <= quiet_r + QUIET_W'(1);
        end

        // A take and a count in the same cycle leave the count as it was.
        if (!watch_ok[band] || !armed_r || move) begin
          missing_r <= '0;
        end else if (miss && !take[band] && !missing_full) begin
          missing_r <= missing_r + MISS_W'(1);
        end else if (take[band] && !miss) begin
          missing_r <= missing_r - MISS_W'(1);
        end

        if (!watch_ok[band] || !armed_r || move) begin
          lost_r <= 1'b0;
        end else if (miss && !take[band] && missing_full) begin
          lost_r <= 1'b1;
        end

        if (!watch_ok[band] || o_fe_pop[band]) begin
          inserting_r <= 1'b0;
        end else if (insert[band]) begin
          inserting_r <= 1'b1;
        end
      end
    end

    // Every entry gets its count as it arrives, primed or not, so the table
    // needs no reset. A band that is not watched arrives with a count of 0.
    always_ff @(posedge i_clk) begin
      if (arrive) begin
        owed_r[next_slot_r]      <= arrive_owed;
        owed_lost_r[next_slot_r] <= arrive_lost;
      end
      if (insert[band] && !take[band]) begin
        owed_r[head_r] <= head_owed - MISS_W'(1);
      end
    end

  end

  // SNAPSHOT
  mls_snapshot #(
      .CHANNELS(CHANNELS)
  ) u_snapshot (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_frame_last   (frame_last_r),
      .i_time_next    (time_next_r),
      .i_snap_enable  (i_glb_cfg.snap_enable),
      .i_snap_epoch   (i_glb_cfg.snap_epoch),
      .i_snap_period  (i_glb_cfg.snap_period),
      .o_snap         (o_snap),
      .i_snap_wr_valid(i_snap_wr_valid),
      .i_snap_wr      (i_snap_wr),
      .o_meas_valid   (o_meas_valid),
      .i_meas_ready   (i_meas_ready),
      .o_meas         (o_meas),
      .o_drop         (snap_drop),
      .o_drop_number  (snap_drop_number),
      .o_snap_drops   (o_snap_drops)
  );

  // EVENT SOURCES
  // A slip is stamped with the sample it spoils. A band going down is held to
  // the last frame cycle and stamped there with the next sample, its first
  // bad one, because the next time is not settled in the first frame cycles.
  // The drop pulse comes in the first cycle of the dropped snapshot's frame,
  // so the current time is that snapshot sample.
  always_comb begin
    for (int band = 0; band < BANDS; band++) begin
      fire[SRC_SLIP+band]      = slip[band];
      fire_arg[SRC_SLIP+band]  = slip_overflow[band] ? SLIP_OVERFLOW : SLIP_UNDERFLOW;
      fire_time[SRC_SLIP+band] = time_next_r;
      fire[SRC_DOWN+band]      = frame_last_r && (went_down[band] || down_due_r[band]);
      fire_arg[SRC_DOWN+band]  = '0;
      fire_time[SRC_DOWN+band] = time_next_r;
    end
    fire[SRC_SNAP_DROP]      = snap_drop;
    fire_arg[SRC_SNAP_DROP]  = snap_drop_number;
    fire_time[SRC_SNAP_DROP] = time_r;
  end

  // EVENT ARBITER
  assign out_free       = !event_valid_r || i_event_ready;

  // Drops are counted a cycle late from a registered vector, and the carry
  // between the two halves of the count is registered. The event adds the
  // vector and the carry that is still pending, so its count is the same as if
  // one adder had been fed directly.
  assign drops_low_sum  = {1'b0, drops_low_r} + 17'($countones(dropped_r));
  assign drops_high_sum = drops_high_r + 16'(drops_carry_r) + 16'(drops_low_sum[16]);
  assign drop_total     = {drops_high_sum, drops_low_sum[15:0]};

  always_comb begin
    event_load = 1'b0;
    event_nxt  = '0;
    for (int source = 0; source < SOURCES; source++) begin
      pick[source] = 1'b0;
    end

    for (int source = SOURCES - 1; source >= 0; source--) begin
      if (out_free && pend_valid_r[source]) begin
        event_load = 1'b1;
        for (int other = 0; other < SOURCES; other++) begin
          pick[other] = (other == source);
        end
      end
    end

    for (int source = 0; source < SOURCES; source++) begin
      slot_free[source] = !pend_valid_r[source] || pick[source];
      if (pick[source]) begin
        event_nxt.channel = 8'hFF;
        event_nxt.sample  = pend_time_r[source];
        event_nxt.args[3] = drop_total;
        if (source == SRC_SNAP_DROP) begin
          event_nxt.code    = EV_SNAP_DROP;
          event_nxt.args[0] = pend_arg_r[source];
        end else if (source >= SRC_DOWN) begin
          event_nxt.code    = EV_FE_DOWN;
          event_nxt.args[0] = 32'(source - SRC_DOWN);
        end else begin
          event_nxt.code    = EV_FE_SLIP;
          event_nxt.args[0] = 32'(source - SRC_SLIP);
          event_nxt.args[1] = pend_arg_r[source];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int source = 0; source < SOURCES; source++) begin
        pend_valid_r[source] <= 1'b0;
      end
      event_valid_r <= 1'b0;
      dropped_r     <= '0;
    end else begin
      for (int source = 0; source < SOURCES; source++) begin
        dropped_r[source] <= fire[source] && !slot_free[source];
        if (fire[source] && slot_free[source]) begin
          pend_valid_r[source] <= 1'b1;
        end else if (pick[source]) begin
          pend_valid_r[source] <= 1'b0;
        end
      end
      if (event_load) begin
        event_valid_r <= 1'b1;
      end else if (i_event_ready) begin
        event_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int source = 0; source < SOURCES; source++) begin
      if (fire[source] && slot_free[source]) begin
        pend_arg_r[source]  <= fire_arg[source];
        pend_time_r[source] <= fire_time[source];
      end
    end
    if (event_load) begin
      event_r <= event_nxt;
    end
  end

  // DROP COUNT
  // The count takes its reset from a local flop, so the reset port does not
  // meet the count's adders.
  always_ff @(posedge i_clk) begin
    count_rst_n_r <= i_rst_n;
  end

  always_ff @(posedge i_clk) begin
    if (!count_rst_n_r) begin
      drops_low_r   <= '0;
      drops_high_r  <= '0;
      drops_carry_r <= 1'b0;
    end else begin
      drops_low_r   <= drops_low_sum[15:0];
      drops_high_r  <= drops_high_r + 16'(drops_carry_r);
      drops_carry_r <= drops_low_sum[16];
    end
  end

  // The rest of the global settings belong to other units.
  logic unused_cfg;
  assign unused_cfg = ^{i_glb_cfg.tmboc_mask, i_glb_cfg.update_delay, i_glb_cfg.band_format,
                        i_glb_cfg.half_bin_word, i_glb_cfg.half_bin_word_e1};

  assign o_event_valid = event_valid_r;
  assign o_event = event_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  property p_frame_strobes;
    @(posedge i_clk) disable iff (!i_rst_n)
      (frame_last_r == (frame_r == FRAME_W'(FRAME_CYCLES - 1))) && (tick_r == (frame_r == '0));
  endproperty
  a_frame_strobes :
  assert property (p_frame_strobes);

  property p_time_next_settled;
    @(posedge i_clk) disable iff (!i_rst_n) (frame_r >= FRAME_W'(2)) |-> (time_next_r == time_r + stime_t'(1));
  endproperty
  a_time_next_settled :
  assert property (p_time_next_settled);

  property p_frame_in_range;
    @(posedge i_clk) disable iff (!i_rst_n) 32'(frame_r) < FRAME_CYCLES;
  endproperty
  a_frame_in_range :
  assert property (p_frame_in_range);

  property p_event_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
      o_event_valid && !i_event_ready |=> o_event_valid && $stable(
        o_event
    );
  endproperty
  a_event_stable :
  assert property (p_event_stable);

  for (genvar band = 0; band < BANDS; band++) begin : g_check
    property p_pop_not_empty;
      @(posedge i_clk) disable iff (!i_rst_n) o_fe_pop[band] |-> (i_fe_fill[band] != '0);
    endproperty
    a_pop_not_empty :
    assert property (p_pop_not_empty);

    // Discarding after an overflow ends well inside the frame of the slip.
    property p_trim_done_by_tick;
      @(posedge i_clk) disable iff (!i_rst_n) frame_last_r |-> (state_r[band] != BAND_TRIM);
    endproperty
    a_trim_done_by_tick :
    assert property (p_trim_done_by_tick);
  end

  for (genvar band = 0; band < BANDS; band++) begin : g_stall_check
    logic [     MISS_W-1:0] given_r                                   [FIFO_DEPTH];
    logic                   given_primed_r                            [FIFO_DEPTH];
    logic [     MISS_W-1:0] inserted_r;
    logic [           31:0] owing;
    logic [FIFO_ADDR_W-1:0] depth;  // place of a slot behind the head
    logic [           31:0] owing_at_move_r;
    logic                   moved_r;

    always_ff @(posedge i_clk) begin
      if (g_stall[band].arrive) begin
        given_r[g_stall[band].next_slot_r] <= g_stall[band].arrive_owed;
        given_primed_r[g_stall[band].next_slot_r] <= watch_ok[band];
      end
      if (!i_rst_n || o_fe_pop[band] || !watch_ok[band]) begin
        inserted_r <= '0;
      end else if (insert[band] && !take[band]) begin
        inserted_r <= inserted_r + MISS_W'(1);
      end
    end

    // Ticks the FIFO still needs for its entries and the samples they carry,
    // taken in the cycle after each move.
    always_comb begin
      owing = 32'(g_stall[band].fill_expect_r);
      for (int slot = 0; slot < FIFO_DEPTH; slot++) begin
        depth = FIFO_ADDR_W'(slot) - g_stall[band].head_r;
        if (FILL_W'(depth) < g_stall[band].fill_expect_r) begin
          owing = owing + 32'(g_stall[band].owed_r[slot]);
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        moved_r         <= 1'b0;
        owing_at_move_r <= '0;
      end else begin
        moved_r <= g_stall[band].move;
        if (moved_r) begin
          owing_at_move_r <= owing;
        end
      end
    end

    property p_insert_at_tick;
      @(posedge i_clk) disable iff (!i_rst_n)
        insert[band] |-> frame_last_r && !ovf_seen[band]
                         && ((i_fe_fill[band] != '0) != take[band]);
    endproperty
    a_insert_at_tick :
    assert property (p_insert_at_tick);

    // Only an entry seen while the band was primed carries missing samples,
    // so the first entry after an underflow never raises a second slip.
    property p_insert_for_primed_entry;
      @(posedge i_clk) disable iff (!i_rst_n)
        insert[band] && (g_stall[band].fill_expect_r != '0) |-> given_primed_r[g_stall[band].head_r];
    endproperty
    a_insert_for_primed_entry :
    assert property (p_insert_for_primed_entry);

    // An entry that leaves with its count used up had exactly that many bad
    // samples put ahead of it.
    property p_inserted_equals_missing;
      @(posedge i_clk) disable iff (!i_rst_n)
        deliver[band] && (g_stall[band].head_owed == '0) && (g_stall[band].fill_expect_r != '0)
        |-> (inserted_r == given_r[g_stall[band].head_r]);
    endproperty
    a_inserted_equals_missing :
    assert property (p_inserted_equals_missing);

    property p_pointer_steps_by_one;
      @(posedge i_clk) disable iff (!i_rst_n)
        watch_ok[band] |-> (i_fe_fill[band] == g_stall[band].fill_expect_r)
                        || (i_fe_fill[band] == g_stall[band].fill_expect_r + FILL_W'(1));
    endproperty
    a_pointer_steps_by_one :
    assert property (p_pointer_steps_by_one);

    // The count grows no faster than the ticks take from it once the FIFO is
    // empty, so it stays within what the FIFO owed after the last move, and it
    // can only be lost where that is more than the count holds.
    property p_missing_bounded;
      @(posedge i_clk) disable iff (!i_rst_n)
        g_stall[band].armed_r && !moved_r |-> (32'(g_stall[band].missing_r) <= owing_at_move_r);
    endproperty
    a_missing_bounded :
    assert property (p_missing_bounded);

    property p_lost_needs_deep_fifo;
      @(posedge i_clk) disable iff (!i_rst_n)
        g_stall[band].lost_r && !moved_r |-> (owing_at_move_r >= (32'd1 << MISS_W));
    endproperty
    a_lost_needs_deep_fifo :
    assert property (p_lost_needs_deep_fifo);

    // LOST STOPS
    property p_count_saturates;
      @(posedge i_clk) disable iff (!i_rst_n)
        g_stall[band].miss && !take[band] && g_stall[band].missing_full
        |=> g_stall[band].missing_full && g_stall[band].lost_r;
    endproperty
    a_count_saturates :
    assert property (p_count_saturates);

    property p_lost_at_full_count;
      @(posedge i_clk) disable iff (!i_rst_n) g_stall[band].lost_r |-> g_stall[band].missing_full;
    endproperty
    a_lost_at_full_count :
    assert property (p_lost_at_full_count);

    property p_no_take_from_lost_count;
      @(posedge i_clk) disable iff (!i_rst_n) take[band] |-> !g_stall[band].lost_r;
    endproperty
    a_no_take_from_lost_count :
    assert property (p_no_take_from_lost_count);

    property p_lost_entry_never_used;
      @(posedge i_clk) disable iff (!i_rst_n)
        (deliver[band] || (insert[band] && !take[band])) |-> !head_lost[band];
    endproperty
    a_lost_entry_never_used :
    assert property (p_lost_entry_never_used);

    property p_flush_after_underflow_slip;
      @(posedge i_clk) disable iff (!i_rst_n)
        (state_nxt[band] == BAND_FLUSH) && (state_r[band] != BAND_FLUSH)
        |-> slip[band] && !slip_overflow[band] && head_lost[band];
    endproperty
    a_flush_after_underflow_slip :
    assert property (p_flush_after_underflow_slip);

    property p_flush_ends_empty;
      @(posedge i_clk) disable iff (!i_rst_n)
        (state_r[band] == BAND_FLUSH) && (state_nxt[band] == BAND_PRIME) |-> fill_empty[band];
    endproperty
    a_flush_ends_empty :
    assert property (p_flush_ends_empty);

    // A take in a cycle that the watch counts in leaves the count as it was.
    property p_take_sees_count_before_addition;
      @(posedge i_clk) disable iff (!i_rst_n) take[band] && g_stall[band].miss |=> $stable(
          g_stall[band].missing_r
      );
    endproperty
    a_take_sees_count_before_addition :
    assert property (p_take_sees_count_before_addition);

    property p_no_count_when_disarmed;
      @(posedge i_clk) disable iff (!i_rst_n) !g_stall[band].armed_r |=> (g_stall[band].missing_r == '0);
    endproperty
    a_no_count_when_disarmed :
    assert property (p_no_count_when_disarmed);
  end

  logic [31:0] drops_check_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drops_check_r <= '0;
    end else begin
      drops_check_r <= drops_check_r + 32'($countones(dropped_r));
    end
  end

  property p_drop_count_exact;
    @(posedge i_clk) disable iff (!i_rst_n) $past(
        i_rst_n
    ) |-> (drop_total == drops_check_r + 32'($countones(
        dropped_r
    )));
  endproperty
  a_drop_count_exact :
  assert property (p_drop_count_exact);

  property p_time_steps_once;
    @(posedge i_clk) disable iff (!i_rst_n) o_tick && $past(
        i_rst_n
    ) && $past(
        frame_last_r
    ) |-> (o_time == $past(
        o_time
    ) + stime_t'(1));
  endproperty
  a_time_steps_once :
  assert property (p_time_steps_once);
`endif

endmodule

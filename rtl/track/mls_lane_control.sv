// Per-slot control state of a lane: applied status, measurement marks, reload requests and snapshots.
module mls_lane_control
  import mls_pkg::*;
  import mls_lane_pkg::*;
#(
    parameter int unsigned LANE = 0,
    parameter int unsigned SLOTS_USED = 16
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_tick,
    input  logic                      i_valid,
    input  logic         [SLOT_W-1:0] i_slot,
    input  logic                      i_snap,
    input  chan_cfg_t                 i_cfg,
    input  slot_state_t               i_state,
    input  chan_status_t              i_status,
    input  logic                      i_applied,          // the pending update applied
    input  logic                      i_loaded,
    input  sample_pair_t              i_sample,
    input  logic                      i_band_slip   [2],
    output chan_status_t              o_status,
    input  logic         [SLOT_W-1:0] i_fetch_slot,
    output logic                      o_fetch_reload,
    input  logic         [SLOT_W-1:0] i_wb_slot,
    input  logic                      i_sample_bad,
    input  logic                      i_push,
    input  logic                      i_dump_bad,
    input  logic                      i_read_error,
    input  logic         [ SLOTS-1:0] i_ver_reload,       // raised at a frame start
    output logic         [ SLOTS-1:0] o_reload_req,
    output logic         [ SLOTS-1:0] o_reload_flag,
    input  logic                      i_reload_done,
    input  logic         [SLOT_W-1:0] i_reload_slot,
    input  logic                      i_reload_ok,
    output logic                      o_snap_valid,
    output snap_t                     o_snap
);

  // PER-SLOT STATE
  chan_status_t             status_r                                                [SLOTS];
  logic         [SLOTS-1:0] band_slip_r;
  logic         [SLOTS-1:0] discontinuous_r;
  logic         [SLOTS-1:0] slip_mark_r;  // slip applied since the last measurement
  logic         [SLOTS-1:0] last_dump_bad_r;
  logic         [SLOTS-1:0] reload_req_r;
  logic         [SLOTS-1:0] reload_failed_r;  // held until a state load or IDLE
  logic         [SLOTS-1:0] reload_mark_r;  // reload reported in this frame

  assign o_status       = status_r[i_slot];
  assign o_fetch_reload = reload_req_r[i_fetch_slot] || reload_failed_r[i_fetch_slot];
  assign o_reload_req   = reload_req_r;

  // The report's own sample stays flagged in the slots served after it in the frame, so the last
  // flagged sample is the report's T in every slot.
  assign o_reload_flag  = reload_req_r | reload_failed_r | reload_mark_r;

  // DISCONTINUITY, CYCLE SLIP AND BAND SLIP
  logic enter_track;
  logic sync_found;
  logic slip_applied;
  logic slip_mark;
  logic measured;
  logic band_bad;
  logic band_slip;
  logic discontinuous;
  logic half_cycle;
  logic half_cycle_before;

  assign enter_track = (i_status.state == ST_TRACK) && (o_status.state != ST_TRACK);
  assign sync_found = i_status.sync && !o_status.sync;
  assign slip_applied = i_applied && i_status.slip;
  assign band_bad = ((i_cfg.band == BAND_L1) ? i_sample.l1.bad : i_sample.l2.bad)
                 || i_band_slip[i_cfg.band];

  // Any bad sample of the band marks the channel until it enters TRACK again. The entry restarts
  // the mark from the bad flag of the integration in progress, so a fault after the dump that
  // decided the entry still counts.
  assign band_slip = (enter_track ? i_state.bad : band_slip_r[i_slot]) || band_bad;
  assign discontinuous = discontinuous_r[i_slot] || i_loaded || slip_applied || sync_found
                      || (half_cycle != half_cycle_before);
  assign slip_mark = slip_mark_r[i_slot] || slip_applied;

  // The record of an IDLE channel holds no measurement, so its snapshot keeps both marks.
  assign measured = i_snap && (i_status.state != ST_IDLE);

  // inverted pilot replica, reported half a cycle back
  assign half_cycle = word_code(i_cfg.signal_type) && i_status.sync && i_status.sec_invert;
  assign half_cycle_before = word_code(i_cfg.signal_type) && o_status.sync && o_status.sec_invert;

  // SNAPSHOT RECORD
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_snap_valid <= 1'b0;
    end else begin
      o_snap_valid <= i_valid && i_snap;
    end
  end

  always_ff @(posedge i_clk) begin
    o_snap.channel <= chan_t'(LANE * SLOTS_USED) + chan_t'(i_slot);
    o_snap.epoch <= i_state.phase.epoch;
    o_snap.chip <= i_state.phase.chip;
    o_snap.chip_frac <= i_state.phase.code_frac[31:16];
    o_snap.carr_cycles   <= i_state.phase.carr_cycles - 32'(half_cycle && !i_state.phase.carr_frac[31]);
    o_snap.carr_frac <= {i_state.phase.carr_frac[31] ^ half_cycle, i_state.phase.carr_frac[30:16]};
    o_snap.carr_rate <= i_state.phase.carr_rate;
    o_snap.code_rate <= i_state.phase.code_rate;
    // The entry's slip bit carries the slot's slip mark rather than the applied bit, so a slip is
    // reported by one measurement only.
    o_snap.status <= '{
        state: i_status.state,
        slip: slip_mark,
        sync: i_status.sync,
        sec_invert: i_status.sec_invert
    };
    o_snap.last_dump_bad <= last_dump_bad_r[i_slot];
    o_snap.discontinuous <= discontinuous;
    o_snap.band_slip <= band_slip;
  end

  // STATE UPDATE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      band_slip_r     <= '0;
      discontinuous_r <= '0;
      slip_mark_r     <= '0;
      last_dump_bad_r <= '0;
      reload_req_r    <= '0;
      reload_failed_r <= '0;
      reload_mark_r   <= '0;
      for (int s = 0; s < int'(SLOTS); s++) begin
        status_r[s] <= '{state: ST_IDLE, slip: 1'b0, sync: 1'b0, sec_invert: 1'b0};
      end
    end else begin
      if (i_valid) begin
        status_r[i_slot]        <= i_status;
        band_slip_r[i_slot]     <= band_slip;
        discontinuous_r[i_slot] <= discontinuous && !measured;
        slip_mark_r[i_slot]     <= slip_mark && !measured;
      end

      if (i_sample_bad) begin
        discontinuous_r[i_wb_slot] <= 1'b1;
      end
      if (i_push) begin
        last_dump_bad_r[i_wb_slot] <= i_dump_bad;
      end

      // A failed reload clears the request too. The ERROR state of the channel applies only
      // UPDATE_DELAY samples later, so the bad words are not fetched again until a state load or
      // IDLE, to avoid a request and a failed reload on every pass.
      if (i_valid && (i_loaded || (i_status.state == ST_IDLE))) begin
        reload_failed_r[i_slot] <= 1'b0;
      end
      if (i_tick) begin
        reload_mark_r <= '0;
      end
      if (i_reload_done) begin
        reload_req_r[i_reload_slot]  <= 1'b0;
        reload_mark_r[i_reload_slot] <= 1'b1;
        if (!i_reload_ok) begin
          reload_failed_r[i_reload_slot] <= 1'b1;
        end
      end
      if (i_read_error && !reload_failed_r[i_wb_slot]) begin
        reload_req_r[i_wb_slot] <= 1'b1;
      end

      // A verification request ignores the failed-reload hold, because its task waits for a
      // report. Coming after the report, it keeps a request raised in the report's cycle.
      for (int s = 0; s < int'(SLOTS); s++) begin
        if (i_ver_reload[s]) begin
          reload_req_r[s] <= 1'b1;
        end
      end
    end
  end

  logic unused_bits;
  assign unused_bits = ^{i_cfg, i_state};

  // ASSERTIONS
`ifndef SYNTHESIS
  property p_reload_done_requested;
    @(posedge i_clk) disable iff (!i_rst_n) i_reload_done |-> reload_req_r[i_reload_slot];
  endproperty
  a_reload_done_requested :
  assert property (p_reload_done_requested);

  // No slot is written back in the first cycle of a frame (see a_write_back_in_frame), so
  // clearing the marks there drops none that the frame still needs.
  property p_mark_one_frame;
    @(posedge i_clk) disable iff (!i_rst_n) i_tick && !i_reload_done |=> (reload_mark_r == '0);
  endproperty
  a_mark_one_frame :
  assert property (p_mark_one_frame);

  // The reload flag of a verification request starts with a frame, so no slot sees it halfway.
  property p_verify_reload_at_tick;
    @(posedge i_clk) disable iff (!i_rst_n) (i_ver_reload != '0) |-> i_tick;
  endproperty
  a_verify_reload_at_tick :
  assert property (p_verify_reload_at_tick);

  property p_verify_reload_raised;
    @(posedge i_clk) disable iff (!i_rst_n) (i_ver_reload != '0) |=> ((reload_req_r & $past(
        i_ver_reload
    )) == $past(
        i_ver_reload
    ));
  endproperty
  a_verify_reload_raised :
  assert property (p_verify_reload_raised);
`endif

endmodule

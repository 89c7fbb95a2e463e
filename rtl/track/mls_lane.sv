// Correlator lane: slot sequencer, per-slot pipeline, dump FIFO and snapshot capture.
module mls_lane
  import mls_pkg::*;
  import mls_lane_pkg::*;
#(
    parameter int unsigned LANE = 0,
    parameter int unsigned SLOTS_USED = 16,
    parameter int unsigned CODE_CHIPS = 10230,
    parameter int unsigned ACC_WIDTH = 28,
    parameter int unsigned CODE_READERS = 3
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_tick,
    input  logic         [FRAME_W-1:0] i_frame_next,
    input  stime_t                     i_time,
    input  stime_t                     i_time_next,
    input  sample_pair_t               i_sample,
    input  logic                       i_snap,
    input  logic                       i_band_slip      [           2],
    input  glb_cfg_t                   i_glb_cfg,
    input  chan_cfg_t                  i_chan_cfg       [       SLOTS],
    input  logic                       i_upd_valid,
    input  logic         [ SLOT_W-1:0] i_upd_slot,
    input  pend_update_t               i_upd,
    output logic                       o_upd_late,
    output logic                       o_load_refused,
    output logic                       o_load_applied,
    output logic         [ SLOT_W-1:0] o_late_slot,
    output logic                       o_dump_valid,
    input  logic                       i_dump_pop,
    output dump_t                      o_dump,
    output logic                       o_boundary_valid,
    output logic         [ SLOT_W-1:0] o_boundary_slot,
    output stime_t                     o_boundary_sample,
    output logic                       o_snap_valid,
    output snap_t                      o_snap,
    input  logic                       i_cw_valid,
    output logic                       o_cw_ready,
    input  code_addr_t                 i_cw_addr,
    input  code_word_t                 i_cw_data,
    input  logic                       i_cw_corrupt,
    input  logic                       i_cr_valid       [CODE_READERS],
    output logic                       o_cr_ready       [CODE_READERS],
    input  code_addr_t                 i_cr_addr        [CODE_READERS],
    output logic                       o_cr_rvalid      [CODE_READERS],
    output code_word_t                 o_cr_rdata,
    output logic         [  SLOTS-1:0] o_reload_req,
    input  logic                       i_reload_done,
    input  logic         [ SLOT_W-1:0] i_reload_slot,
    input  logic                       i_reload_ok
);

  localparam int unsigned CODE_WORDS = (CODE_CHIPS + CODE_WORD_CHIPS - 1) / CODE_WORD_CHIPS;
  localparam int unsigned STATE_W = $bits(slot_state_t);

  // PER-SLOT CONTROL STATE
  chan_status_t               status_r                                            [SLOTS];
  logic         [  SLOTS-1:0] band_slip_r;
  logic         [  SLOTS-1:0] discontinuous_r;
  logic         [  SLOTS-1:0] last_dump_bad_r;
  logic         [  SLOTS-1:0] reload_req_r;
  logic         [  SLOTS-1:0] reload_failed_r;  // held until a state load or IDLE

  // SLOT SEQUENCER
  // The lane keeps the frame cycle of the next cycle and of this one in its own registers, so the
  // time base's counter drives neither the state RAM nor the due compare. The next cycle's slot
  // selects its pending update one cycle early.
  logic         [FRAME_W-1:0] ahead_r;
  logic         [FRAME_W-1:0] frame_cycle_r;
  logic                       p0_valid;
  logic         [ SLOT_W-1:0] p0_slot;
  stime_t                     ahead_time;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ahead_r       <= FRAME_W'(1);
      frame_cycle_r <= '0;
    end else begin
      ahead_r       <= (32'(i_frame_next) == FRAME_CYCLES - 1) ? '0 : i_frame_next + FRAME_W'(1);
      frame_cycle_r <= ahead_r;
    end
  end

  assign p0_valid   = 32'(frame_cycle_r) < SLOTS_USED;
  assign p0_slot    = SLOT_W'(frame_cycle_r);
  assign ahead_time = (ahead_r == '0) ? i_time_next : i_time;

  // STATE RAM
  logic                     wb_valid;
  logic        [SLOT_W-1:0] wb_slot;
  slot_state_t              wb_state;
  slot_state_t              rd_state;

  mls_ram_1r1w #(
      .WORDS(SLOTS),
      .WIDTH(STATE_W)
  ) u_state_ram (
      .i_clk  (i_clk),
      .i_we   (wb_valid),
      .i_waddr(wb_slot),
      .i_wdata(wb_state),
      .i_re   (p0_valid),
      .i_raddr(p0_slot),
      .o_rdata(rd_state)
  );

  // STAGE 1: PENDING UPDATE
  logic                   s1_valid_r;
  logic      [SLOT_W-1:0] s1_slot_r;
  stime_t                 s1_time_r;
  logic                   s1_snap_r;
  chan_cfg_t              s1_cfg_r;  // taken in the read cycle, out of the apply path
  logic                   s1_due_r;
  logic                   s1_late_r;
  logic                   p0_due;
  logic                   p0_late;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= p0_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_slot_r <= p0_slot;
    s1_cfg_r  <= i_chan_cfg[p0_slot];
    s1_time_r <= i_time;
    s1_snap_r <= i_snap;
    s1_due_r  <= p0_due;
    s1_late_r <= p0_late;
  end

  logic                      pend_valid;
  pend_update_t              pend_update;
  logic                      pend_load_ready;
  logic         [CHIP_W-1:0] pend_dump_pos;
  cache_word_t  [WINDOW-1:0] pend_words;
  sec_bit_t     [WINDOW-1:0] pend_sec;
  sec_bit_t     [WINDOW-1:0] pend_shift_sec;
  logic                      pend_fetch_need;
  code_addr_t                pend_fetch_addr;
  logic                      fill_valid;
  code_word_t                mem_word;
  logic                      mem_pilot_ok;
  logic                      mem_data_ok;
  logic                      s1_consume;
  logic                      s2_valid_r;
  logic         [SLOT_W-1:0] s2_slot_r;
  chan_status_t              s2_status_r;
  slot_state_t               s2_next;
  logic         [SLOT_W-1:0] s3_slot_r;
  code_addr_t                s3_fetch_addr_r;

  mls_lane_pending #(
      .CODE_WORDS(CODE_WORDS)
  ) u_pending (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_chan_cfg       (i_chan_cfg),
      .i_upd_valid      (i_upd_valid),
      .i_upd_slot       (i_upd_slot),
      .i_upd            (i_upd),
      .i_ahead_slot     (SLOT_W'(ahead_r)),
      .i_ahead_time     (ahead_time),
      .i_early_slot     (p0_slot),
      .i_time           (i_time),
      .o_early_due      (p0_due),
      .o_early_late     (p0_late),
      .i_read_slot      (s1_slot_r),
      .i_consume        (s1_consume),
      .o_pending        (pend_valid),
      .o_update         (pend_update),
      .o_load_ready     (pend_load_ready),
      .o_load_dump_pos  (pend_dump_pos),
      .o_load_words     (pend_words),
      .o_load_sec       (pend_sec),
      .i_read_sec_index (rd_state.phase.sec_index),
      .o_shift_sec      (pend_shift_sec),
      .i_fetch_valid    (s2_valid_r),
      .i_fetch_slot     (s2_slot_r),
      .i_fetch_sec_index(s2_next.phase.sec_index),
      .i_fetch_synced   (s2_status_r.sync),
      .o_fetch_need     (pend_fetch_need),
      .o_fetch_addr     (pend_fetch_addr),
      .i_fill_valid     (fill_valid),
      .i_fill_slot      (s3_slot_r),
      .i_fill_addr      (s3_fetch_addr_r),
      .i_fill_word      (mem_word),
      .i_fill_pilot_ok  (mem_pilot_ok),
      .i_fill_data_ok   (mem_data_ok)
  );

  // L2C GENERATOR PLACEMENT
  logic        s1_l2c;
  logic        s1_step_due;
  logic        jump_ready;
  logic [31:0] jump_cm_state;
  logic [31:0] jump_cl_state;
  logic [19:0] jump_cl_count;
  logic [19:0] jump_cm_position;
  logic        s1_load_ready;

  assign s1_l2c = s1_cfg_r.signal_type == SIG_L2C;
  assign s1_step_due = s1_valid_r && s1_l2c && pend_valid && pend_update.step && !pend_update.load
                    && (s1_time_r + stime_t'(L2C_STEP_LEAD) == pend_update.apply);
  assign s1_load_ready = pend_load_ready && (!s1_l2c || jump_ready);

  mls_lane_jump u_jump (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_chan_cfg       (i_chan_cfg),
      .i_upd_valid      (i_upd_valid),
      .i_upd_slot       (i_upd_slot),
      .i_upd            (i_upd),
      .i_step_valid     (s1_step_due),
      .i_step_slot      (s1_slot_r),
      .i_step_phase     (rd_state.phase),
      .i_step_sixteenths(pend_update.step_sixteenths),
      .i_early_slot     (p0_slot),
      .i_read_slot      (s1_slot_r),
      .o_ready          (jump_ready),
      .o_cm_state       (jump_cm_state),
      .o_cl_state       (jump_cl_state),
      .o_cl_count       (jump_cl_count),
      .o_cm_position    (jump_cm_position)
  );

  slot_state_t  s1_state;
  chan_status_t s1_status;
  logic         s1_apply_consume;
  logic         s1_loaded;
  logic         s1_late;
  logic         s1_refused;
  mls_lane_apply u_apply (
      .i_state        (rd_state),
      .i_status       (status_r[s1_slot_r]),
      .i_cfg          (s1_cfg_r),
      .i_due          (s1_due_r),
      .i_late         (s1_late_r),
      .i_update       (pend_update),
      .i_load_ready   (s1_load_ready),
      .i_jump_ready   (jump_ready),
      .i_jump_cm_state(jump_cm_state),
      .i_jump_cl_state(jump_cl_state),
      .i_jump_cl_count(jump_cl_count),
      .i_load_dump_pos(pend_dump_pos),
      .i_load_words   (pend_words),
      .i_load_sec     (pend_sec),
      .i_shift_sec    (pend_shift_sec),
      .o_state        (s1_state),
      .o_status       (s1_status),
      .o_consume      (s1_apply_consume),
      .o_loaded       (s1_loaded),
      .o_late         (s1_late),
      .o_refused      (s1_refused)
  );

  assign s1_consume = s1_valid_r && s1_apply_consume;

  // discontinuity and band slip
  logic s1_enter_track;
  logic s1_sync_found;
  logic s1_band_bad;
  logic s1_band_slip;
  logic s1_discontinuous;

  assign s1_enter_track = (s1_status.state == ST_TRACK) && (status_r[s1_slot_r].state != ST_TRACK);
  assign s1_sync_found = s1_status.sync && !status_r[s1_slot_r].sync;
  assign s1_band_bad = ((s1_cfg_r.band == BAND_L1) ? i_sample.l1.bad : i_sample.l2.bad)
                    || i_band_slip[s1_cfg_r.band];

  // Any bad sample of the band marks the channel until it enters TRACK again. The entry restarts
  // the mark from the bad flag of the integration in progress, so a fault after the dump that
  // decided the entry still counts.
  assign s1_band_slip = (s1_enter_track ? s1_state.bad : band_slip_r[s1_slot_r]) || s1_band_bad;
  assign s1_discontinuous = discontinuous_r[s1_slot_r] || s1_loaded || s1_status.slip
                         || s1_sync_found;

  // SNAPSHOT AND LATE REPORTS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_snap_valid   <= 1'b0;
      o_upd_late     <= 1'b0;
      o_load_refused <= 1'b0;
      o_load_applied <= 1'b0;
      o_late_slot    <= '0;
    end else begin
      o_snap_valid   <= s1_valid_r && s1_snap_r;
      o_upd_late     <= s1_valid_r && s1_late;
      o_load_refused <= s1_valid_r && s1_refused;
      o_load_applied <= s1_valid_r && s1_loaded;
      o_late_slot    <= s1_slot_r;
    end
  end

  always_ff @(posedge i_clk) begin
    o_snap.channel       <= chan_t'(LANE * SLOTS_USED) + chan_t'(s1_slot_r);
    o_snap.epoch         <= s1_state.phase.epoch;
    o_snap.chip          <= s1_state.phase.chip;
    o_snap.chip_frac     <= s1_state.phase.code_frac[31:16];
    o_snap.carr_cycles   <= s1_state.phase.carr_cycles;
    o_snap.carr_frac     <= s1_state.phase.carr_frac[31:16];
    o_snap.carr_rate     <= s1_state.phase.carr_rate;
    o_snap.code_rate     <= s1_state.phase.code_rate;
    o_snap.status        <= s1_status;
    o_snap.last_dump_bad <= last_dump_bad_r[s1_slot_r];
    o_snap.discontinuous <= s1_discontinuous;
    o_snap.band_slip     <= s1_band_slip;
  end

  // STAGE 2: NCO ADVANCE AND CODE FETCH
  stime_t      s2_time_r;
  slot_state_t s2_state_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_slot_r   <= s1_slot_r;
    s2_time_r   <= s1_time_r;
    s2_state_r  <= s1_state;
    s2_status_r <= s1_status;
  end

  logic                              s2_dump;
  logic                              s2_carr_carry;
  logic       [           4:0]       s2_carr_index;
  logic       [PILOT_ARMS-1:0][31:0] s2_arm_frac;
  logic       [PILOT_ARMS-1:0][ 5:0] s2_arm_mod33;
  logic       [      ARMS-1:0]       s2_code_nonzero;
  logic       [      ARMS-1:0]       s2_code_bit;
  logic       [      ARMS-1:0]       s2_code_ok;
  logic                              s2_sec_bit;
  logic                              s2_sec_ok;
  logic                              s2_fetch_valid;
  code_addr_t                        s2_fetch_addr;
  logic                              s2_fetch_own;
  logic                              s2_fetch_sec;
  logic       [           1:0]       s2_fetch_index;

  mls_lane_nco #(
      .CODE_WORDS(CODE_WORDS)
  ) u_nco (
      .i_state          (s2_state_r),
      .i_status         (s2_status_r),
      .i_cfg            (i_chan_cfg[s2_slot_r]),
      .i_slot           (s2_slot_r),
      .i_reload_req     (reload_req_r[s2_slot_r] || reload_failed_r[s2_slot_r]),
      .i_load_fetch_need(pend_fetch_need),
      .i_load_fetch_addr(pend_fetch_addr),
      .o_state          (s2_next),
      .o_carr_carry     (s2_carr_carry),
      .o_dump           (s2_dump),
      .o_carr_index     (s2_carr_index),
      .o_arm_frac       (s2_arm_frac),
      .o_arm_mod33      (s2_arm_mod33),
      .o_code_nonzero   (s2_code_nonzero),
      .o_code_bit       (s2_code_bit),
      .o_code_ok        (s2_code_ok),
      .o_sec_bit        (s2_sec_bit),
      .o_sec_ok         (s2_sec_ok),
      .o_fetch_valid    (s2_fetch_valid),
      .o_fetch_addr     (s2_fetch_addr),
      .o_fetch_own      (s2_fetch_own),
      .o_fetch_sec      (s2_fetch_sec),
      .o_fetch_index    (s2_fetch_index)
  );

  // CODE MEMORY
  logic lane_read;

  assign lane_read = s2_valid_r && s2_fetch_valid;

  mls_lane_codemem #(
      .CODE_WORDS  (CODE_WORDS),
      .CODE_READERS(CODE_READERS)
  ) u_codemem (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_lane_valid   (lane_read),
      .i_lane_addr    (s2_fetch_addr),
      .o_lane_word    (mem_word),
      .o_lane_pilot_ok(mem_pilot_ok),
      .o_lane_data_ok (mem_data_ok),
      .i_cw_valid     (i_cw_valid),
      .o_cw_ready     (o_cw_ready),
      .i_cw_addr      (i_cw_addr),
      .i_cw_data      (i_cw_data),
      .i_cw_corrupt   (i_cw_corrupt),
      .i_cr_valid     (i_cr_valid),
      .o_cr_ready     (o_cr_ready),
      .i_cr_addr      (i_cr_addr),
      .o_cr_rvalid    (o_cr_rvalid),
      .o_cr_rdata     (o_cr_rdata)
  );

  // STAGE 3: REPLICA AND CARRIER WIPE
  logic                                s3_valid_r;
  stime_t                              s3_time_r;
  slot_state_t                         s3_state_r;
  logic                                s3_carr_carry_r;
  chan_status_t                        s3_status_r;
  logic                                s3_dump_r;
  logic         [           4:0]       s3_carr_index_r;
  logic         [PILOT_ARMS-1:0][31:0] s3_arm_frac_r;
  logic         [PILOT_ARMS-1:0][ 5:0] s3_arm_mod33_r;
  logic         [      ARMS-1:0]       s3_code_nonzero_r;
  logic         [      ARMS-1:0]       s3_code_bit_r;
  logic         [      ARMS-1:0]       s3_code_ok_r;
  logic                                s3_sec_bit_r;
  logic                                s3_sec_ok_r;
  logic                                s3_fetch_valid_r;
  logic                                s3_fetch_own_r;
  logic                                s3_fetch_sec_r;
  logic         [           1:0]       s3_fetch_index_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r       <= 1'b0;
      s3_fetch_valid_r <= 1'b0;
    end else begin
      s3_valid_r       <= s2_valid_r;
      s3_fetch_valid_r <= lane_read;
    end
  end

  always_ff @(posedge i_clk) begin
    s3_slot_r         <= s2_slot_r;
    s3_time_r         <= s2_time_r;
    s3_state_r        <= s2_next;
    s3_carr_carry_r   <= s2_carr_carry;
    s3_status_r       <= s2_status_r;
    s3_dump_r         <= s2_dump;
    s3_carr_index_r   <= s2_carr_index;
    s3_arm_frac_r     <= s2_arm_frac;
    s3_arm_mod33_r    <= s2_arm_mod33;
    s3_code_nonzero_r <= s2_code_nonzero;
    s3_code_bit_r     <= s2_code_bit;
    s3_code_ok_r      <= s2_code_ok;
    s3_sec_bit_r      <= s2_sec_bit;
    s3_sec_ok_r       <= s2_sec_ok;
    s3_fetch_addr_r   <= s2_fetch_addr;
    s3_fetch_own_r    <= s2_fetch_own;
    s3_fetch_sec_r    <= s2_fetch_sec;
    s3_fetch_index_r  <= s2_fetch_index;
  end

  // CARRIER CYCLE COUNT
  slot_state_t s3_advanced;

  always_comb begin
    s3_advanced = s3_state_r;
    s3_advanced.phase.carr_cycles = s3_state_r.phase.carr_cycles
                                  + {32{s3_state_r.phase.carr_rate[31]}}
                                  + 32'(s3_carr_carry_r);
  end

  logic s3_read_error;

  assign fill_valid    = s3_fetch_valid_r && !s3_fetch_own_r;
  assign s3_read_error = s3_valid_r && s3_fetch_valid_r && !(mem_pilot_ok && mem_data_ok);

  chan_cfg_t                 s3_cfg;
  band_sample_t              s3_sample;
  replica_t     [  ARMS-1:0] s3_replica;
  logic signed  [WIPE_W-1:0] s3_wipe_i;
  logic signed  [WIPE_W-1:0] s3_wipe_q;
  logic                      s3_parity;

  assign s3_cfg    = i_chan_cfg[s3_slot_r];
  assign s3_sample = (s3_cfg.band == BAND_L1) ? i_sample.l1 : i_sample.l2;

  mls_lane_arms u_arms (
      .i_arm_frac    (s3_arm_frac_r),
      .i_arm_mod33   (s3_arm_mod33_r),
      .i_code_nonzero(s3_code_nonzero_r),
      .i_code_bit    (s3_code_bit_r),
      .i_code_ok     (s3_code_ok_r),
      .i_sec_bit     (s3_sec_bit_r),
      .i_sec_ok      (s3_sec_ok_r),
      .i_status      (s3_status_r),
      .i_cfg         (s3_cfg),
      .i_tmboc_mask  (i_glb_cfg.tmboc_mask),
      .i_carr_index  (s3_carr_index_r),
      .i_sample      (s3_sample),
      .o_replica     (s3_replica),
      .o_wipe_i      (s3_wipe_i),
      .o_wipe_q      (s3_wipe_q),
      .o_parity      (s3_parity)
  );

  // STAGE 4: ACCUMULATE, DUMP AND WRITE BACK
  logic                      s4_valid_r;
  logic         [SLOT_W-1:0] s4_slot_r;
  logic         [SLOT_W-1:0] s4_write_slot_r;  // copy for the state RAM address
  stime_t                    s4_time_r;
  slot_state_t               s4_state_r;
  chan_status_t              s4_status_r;
  logic                      s4_dump_r;
  replica_t     [  ARMS-1:0] s4_replica_r;
  logic signed  [WIPE_W-1:0] s4_wipe_i_r;
  logic signed  [WIPE_W-1:0] s4_wipe_q_r;
  logic                      s4_parity_r;
  logic                      s4_read_error_r;
  logic                      s4_bad_r;
  logic                      s4_add_r;
  logic                      s4_fill_r;
  logic                      s4_fill_sec_r;
  logic         [       1:0] s4_fill_index_r;
  code_word_t                s4_fill_word_r;
  logic                      s4_fill_pilot_ok_r;
  logic                      s4_fill_data_ok_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s4_valid_r <= 1'b0;
      s4_fill_r <= 1'b0;
      s4_read_error_r <= 1'b0;
    end else begin
      s4_valid_r <= s3_valid_r;
      s4_fill_r <= s3_fetch_valid_r && s3_fetch_own_r;
      s4_read_error_r <= s3_read_error;
    end
  end

  always_ff @(posedge i_clk) begin
    s4_slot_r          <= s3_slot_r;
    s4_write_slot_r    <= s3_slot_r;
    s4_time_r          <= s3_time_r;
    s4_state_r         <= s3_advanced;
    s4_status_r        <= s3_status_r;
    s4_dump_r          <= s3_dump_r;
    s4_replica_r       <= s3_replica;
    s4_wipe_i_r        <= s3_wipe_i;
    s4_wipe_q_r        <= s3_wipe_q;
    s4_parity_r        <= s3_parity;
    s4_bad_r           <= s3_sample.bad;
    s4_add_r           <= (s3_status_r.state != ST_IDLE) && !s3_sample.bad;
    s4_fill_sec_r      <= s3_fetch_sec_r;
    s4_fill_index_r    <= s3_fetch_index_r;
    s4_fill_word_r     <= mem_word;
    s4_fill_pilot_ok_r <= mem_pilot_ok;
    s4_fill_data_ok_r  <= mem_data_ok;
  end

  logic                                    s4_active;
  logic [       ACCS-1:0][ACC_STORE_W-1:0] s4_acc;
  logic                                    s4_saturated;
  logic [            5:0]                  s4_sec_position;
  logic [SEC_INDEX_W-1:0]                  s4_sec_index;
  logic [SEC_INDEX_W-1:0]                  s4_sec_len;

  assign s4_sec_len = i_chan_cfg[s4_slot_r].sec_len;
  assign s4_active  = s4_status_r.state != ST_IDLE;

  mls_lane_acc #(
      .ACC_WIDTH(ACC_WIDTH)
  ) u_acc (
      .i_acc      (s4_state_r.acc),
      .i_replica  (s4_replica_r),
      .i_wipe_i   (s4_wipe_i_r),
      .i_wipe_q   (s4_wipe_q_r),
      .i_enable   (s4_add_r),
      .o_acc      (s4_acc),
      .o_saturated(s4_saturated)
  );

  // secondary entry k holds index + k - 1
  always_comb begin
    case (s4_fill_index_r)
      2'(WIN_PREV): s4_sec_index = sec_prev(s4_state_r.phase.sec_index, s4_sec_len);
      2'(WIN_NEXT): s4_sec_index = sec_next(s4_state_r.phase.sec_index, s4_sec_len);
      default: s4_sec_index = s4_state_r.phase.sec_index;
    endcase
  end

  assign s4_sec_position = s4_sec_index[5:0];

  logic s4_int_bad;
  logic s4_int_parity;
  logic s4_int_saturated;
  logic s4_dump_bad;

  assign s4_int_bad = s4_state_r.bad || (s4_active && s4_bad_r);
  assign s4_int_parity = s4_state_r.parity || (s4_active && s4_parity_r) || s4_read_error_r;
  assign s4_int_saturated = s4_state_r.saturated || (s4_active && s4_saturated);
  assign s4_dump_bad      = s4_int_bad || s4_int_parity || reload_req_r[s4_slot_r]
                         || reload_failed_r[s4_slot_r];

  always_comb begin
    wb_state = s4_state_r;
    wb_state.acc = s4_acc;
    wb_state.bad = s4_int_bad;
    wb_state.parity = s4_int_parity;
    wb_state.saturated = s4_int_saturated;
    if (s4_dump_r) begin
      wb_state.acc = '0;
      wb_state.bad = 1'b0;
      wb_state.parity = 1'b0;
      wb_state.saturated = 1'b0;
    end
    if (s4_fill_r && !s4_fill_sec_r) begin
      wb_state.words[s4_fill_index_r] = '{
          valid: 1'b1,
          pilot_ok: s4_fill_pilot_ok_r,
          data_ok: s4_fill_data_ok_r,
          word: s4_fill_word_r
      };
    end
    if (s4_fill_r && s4_fill_sec_r) begin
      wb_state.sec[s4_fill_index_r] = '{
          valid: 1'b1,
          ok: sec_ok(s4_fill_pilot_ok_r, s4_fill_data_ok_r, s4_sec_position[5]),
          value: sec_value(s4_fill_word_r, s4_sec_position)
      };
    end
  end

  assign wb_valid = s4_valid_r;
  assign wb_slot  = s4_write_slot_r;

  // DUMP FIFO
  dump_t fifo_in;
  logic  fifo_push;
  logic  fifo_full;

  always_comb begin
    fifo_in.channel   = chan_t'(LANE * SLOTS_USED) + chan_t'(s4_slot_r);
    fifo_in.sample    = s4_time_r;
    fifo_in.bad       = s4_dump_bad;
    fifo_in.parity    = s4_int_parity;
    fifo_in.reload    = reload_req_r[s4_slot_r] || reload_failed_r[s4_slot_r];
    fifo_in.saturated = s4_int_saturated;
    fifo_in.phase     = s4_state_r.phase;
    fifo_in.status    = s4_status_r;
    for (int k = 0; k < int'(ACCS); k++) begin
      fifo_in.acc[k] = s4_acc[k];
    end
  end

  assign fifo_push = s4_valid_r && s4_dump_r;

  mls_lane_fifo u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (fifo_push),
      .i_dump (fifo_in),
      .o_valid(o_dump_valid),
      .i_pop  (i_dump_pop),
      .o_dump (o_dump),
      .o_full (fifo_full)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_boundary_valid <= 1'b0;
    end else begin
      o_boundary_valid <= fifo_push;
    end
  end

  always_ff @(posedge i_clk) begin
    o_boundary_slot   <= s4_slot_r;
    o_boundary_sample <= s4_time_r;
  end

  // CONTROL STATE UPDATE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      band_slip_r     <= '0;
      discontinuous_r <= '0;
      last_dump_bad_r <= '0;
      reload_req_r    <= '0;
      reload_failed_r <= '0;
      for (int s = 0; s < int'(SLOTS); s++) begin
        status_r[s] <= '{state: ST_IDLE, slip: 1'b0, sync: 1'b0, sec_invert: 1'b0};
      end
    end else begin
      if (s1_valid_r) begin
        status_r[s1_slot_r]        <= s1_status;
        band_slip_r[s1_slot_r]     <= s1_band_slip;
        discontinuous_r[s1_slot_r] <= s1_discontinuous && !s1_snap_r;
      end

      if (s4_valid_r && s4_active && s4_bad_r) begin
        discontinuous_r[s4_slot_r] <= 1'b1;
      end
      if (fifo_push) begin
        last_dump_bad_r[s4_slot_r] <= s4_dump_bad;
      end

      // A failed reload clears the request too. The ERROR state of the channel applies only
      // UPDATE_DELAY samples later, so the bad words are not fetched again until a state load or
      // IDLE, to avoid a request and a failed reload on every pass.
      if (s1_valid_r && (s1_loaded || (s1_status.state == ST_IDLE))) begin
        reload_failed_r[s1_slot_r] <= 1'b0;
      end
      if (i_reload_done) begin
        reload_req_r[i_reload_slot] <= 1'b0;
        if (!i_reload_ok) begin
          reload_failed_r[i_reload_slot] <= 1'b1;
        end
      end
      if (s3_read_error && !reload_failed_r[s3_slot_r]) begin
        reload_req_r[s3_slot_r] <= 1'b1;
      end
    end
  end

  assign o_reload_req = reload_req_r;

  logic unused_bits;
  assign unused_bits = ^{i_glb_cfg, i_tick, s4_sec_index[SEC_INDEX_W-1:6]};

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [SLOTS-1:0][1:0] served_r;
  logic                  frame_seen_r;
  logic                  served_all;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      served_r     <= '0;
      frame_seen_r <= 1'b0;
    end else begin
      if (i_tick) begin
        served_r     <= '0;
        frame_seen_r <= 1'b1;
      end
      if (wb_valid && (served_r[wb_slot] != 2'd3)) begin
        served_r[wb_slot] <= served_r[wb_slot] + 2'd1;
      end
    end
  end

  always_comb begin
    served_all = 1'b1;
    for (int s = 0; s < int'(SLOTS); s++) begin
      if (served_r[s] != ((s < int'(SLOTS_USED)) ? 2'd1 : 2'd0)) begin
        served_all = 1'b0;
      end
    end
  end

  property p_every_slot_once;
    @(posedge i_clk) disable iff (!i_rst_n) (i_tick && frame_seen_r) |-> served_all;
  endproperty
  a_every_slot_once :
  assert property (p_every_slot_once);

  property p_tick_at_cycle_zero;
    @(posedge i_clk) disable iff (!i_rst_n) i_tick == (frame_cycle_r == '0);
  endproperty
  a_tick_at_cycle_zero :
  assert property (p_tick_at_cycle_zero);

  property p_update_slot_populated;
    @(posedge i_clk) disable iff (!i_rst_n) i_upd_valid |-> (32'(i_upd_slot) < SLOTS_USED);
  endproperty
  a_update_slot_populated :
  assert property (p_update_slot_populated);

  property p_reload_done_requested;
    @(posedge i_clk) disable iff (!i_rst_n) i_reload_done |-> reload_req_r[i_reload_slot];
  endproperty
  a_reload_done_requested :
  assert property (p_reload_done_requested);

  // All slots dumping in one frame fit without a pop, and the loop engine drains them long before
  // the slots dump again.
  property p_dump_fifo_room;
    @(posedge i_clk) disable iff (!i_rst_n) fifo_push |-> !fifo_full;
  endproperty
  a_dump_fifo_room :
  assert property (p_dump_fifo_room);

  property p_due_update_pending;
    @(posedge i_clk) disable iff (!i_rst_n) (s1_valid_r && s1_due_r) |-> pend_valid;
  endproperty
  a_due_update_pending :
  assert property (p_due_update_pending);

  // The write lands at the edge that ends the write-back cycle.
  logic [SLOTS-1:0][31:0] read_cycle_r;
  logic [     31:0]       cycle_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycle_r <= '0;
    end else begin
      cycle_r <= cycle_r + 32'd1;
      if (p0_valid) begin
        read_cycle_r[p0_slot] <= cycle_r;
      end
    end
  end

  property p_slot_turnaround;
    @(posedge i_clk) disable iff (!i_rst_n) wb_valid |-> (cycle_r + 32'd1 - read_cycle_r[wb_slot] <= 32'd21);
  endproperty
  a_slot_turnaround :
  assert property (p_slot_turnaround);

  // The chip predicted at the step's jump request is the chip the step lands on.
  property p_l2c_step_placed;
    @(posedge i_clk) disable iff (!i_rst_n)
      (s1_valid_r && s1_l2c && s1_apply_consume && pend_update.step && jump_ready && !s1_refused)
      |-> (20'(s1_state.phase.chip >> 1) == jump_cm_position);
  endproperty
  a_l2c_step_placed :
  assert property (p_l2c_step_placed);

  property p_ahead_in_step;
    @(posedge i_clk) disable iff (!i_rst_n)
      32'(ahead_r) == ((32'(frame_cycle_r) == FRAME_CYCLES - 1) ? 0 : 32'(frame_cycle_r) + 1);
  endproperty
  a_ahead_in_step :
  assert property (p_ahead_in_step);

  property p_write_back_in_frame;
    @(posedge i_clk) disable iff (!i_rst_n) wb_valid |-> (frame_cycle_r != '0);
  endproperty
  a_write_back_in_frame :
  assert property (p_write_back_in_frame);
`endif

endmodule

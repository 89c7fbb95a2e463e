// Correlator lane: slot sequencer, per-slot pipeline and snapshot capture.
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
    input  logic                       i_code_change    [       SLOTS],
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
    output logic                       o_cr_ok,
    input  logic         [  SLOTS-1:0] i_verify_reload,
    output logic         [  SLOTS-1:0] o_reload_req,
    input  logic                       i_reload_done,
    input  logic         [ SLOT_W-1:0] i_reload_slot,
    input  logic                       i_reload_ok
);

  localparam int unsigned CODE_WORDS = (CODE_CHIPS + CODE_WORD_CHIPS - 1) / CODE_WORD_CHIPS;
  localparam int unsigned STATE_W = $bits(slot_state_t);

  // SLOT SEQUENCER
  // The lane keeps the frame cycle of the next cycle and of this one in its own registers, so the
  // time base's counter drives neither the state RAM nor the due compare. The next cycle's slot
  // selects its pending update one cycle early. Lane L serves slot s in frame cycle s + L, so the
  // two lanes' pipeline registers never hold equal values and synthesis keeps one set per lane.
  logic   [FRAME_W-1:0] ahead_r;
  logic   [FRAME_W-1:0] frame_cycle_r;
  logic   [       31:0] p0_position;  // wraps below lane 1's first cycle
  logic                 p0_valid;
  logic   [ SLOT_W-1:0] p0_slot;
  stime_t               ahead_time;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ahead_r       <= FRAME_W'(1);
      frame_cycle_r <= '0;
    end else begin
      ahead_r       <= (32'(i_frame_next) == FRAME_CYCLES - 1) ? '0 : i_frame_next + FRAME_W'(1);
      frame_cycle_r <= ahead_r;
    end
  end

  assign p0_position = 32'(frame_cycle_r) - LANE;
  assign p0_valid    = p0_position < SLOTS_USED;
  assign p0_slot     = SLOT_W'(p0_position);
  assign ahead_time  = (ahead_r == '0) ? i_time_next : i_time;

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

  logic         [ SLOTS-1:0] load_pending;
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
  logic         [SLOT_W-1:0] s4_slot;
  code_addr_t                s4_fill_addr;
  logic         [ SLOTS-1:0] reload_req;
  logic         [ SLOTS-1:0] reload_flag;
  logic                      s2_reload;
  logic                      recount_valid;
  logic                      recount_changed;
  logic         [CHIP_W-1:0] recount_dump_pos;
  logic         [CHIP_W-1:0] recount_length;
  logic         [SLOT_W-1:0] recount_slot;

  mls_lane_pending #(
      .CODE_WORDS(CODE_WORDS)
  ) u_pending (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_chan_cfg       (i_chan_cfg),
      .i_code_change    (i_code_change),
      .i_upd_valid      (i_upd_valid),
      .i_upd_slot       (i_upd_slot),
      .i_upd            (i_upd),
      .o_load_pending   (load_pending),
      .i_ahead_slot     (SLOT_W'(ahead_r - FRAME_W'(LANE))),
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
      .i_fill_slot      (s4_slot),
      .i_fill_addr      (s4_fill_addr),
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
      .i_code_change    (i_code_change),
      .i_load_pending   (load_pending),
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

  slot_state_t               s1_state;
  chan_status_t              s1_status;
  chan_status_t              s1_status_before;  // applied status before this pass
  logic                      s1_apply_consume;
  logic                      s1_applied;
  logic                      s1_loaded;
  logic                      s1_late;
  logic                      s1_refused;
  logic         [CHIP_W-1:0] s1_count_length;  // length the count ran under before this pass
  logic         [CHIP_W-1:0] s1_length;

  // The count of a slot runs under the length that its last recount read, and a set that lands
  // after that read is taken by the next one, so no pass meets a length its count was not made for.
  assign s1_count_length = recount_valid ? recount_length : s1_cfg_r.dump_chips;

  mls_lane_apply u_apply (
      .i_state        (rd_state),
      .i_status       (s1_status_before),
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
      .i_length       (s1_count_length),
      .i_recount      (s1_valid_r && recount_changed),
      .i_recount_pos  (recount_dump_pos),
      .i_load_words   (pend_words),
      .i_load_sec     (pend_sec),
      .i_shift_sec    (pend_shift_sec),
      .o_state        (s1_state),
      .o_status       (s1_status),
      .o_consume      (s1_apply_consume),
      .o_loaded       (s1_loaded),
      .o_late         (s1_late),
      .o_refused      (s1_refused),
      .o_length       (s1_length)
  );

  assign s1_consume = s1_valid_r && s1_apply_consume;
  assign s1_applied = s1_apply_consume && !s1_refused;

  // LATE AND LOAD REPORTS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_upd_late     <= 1'b0;
      o_load_refused <= 1'b0;
      o_load_applied <= 1'b0;
      o_late_slot    <= '0;
    end else begin
      o_upd_late     <= s1_valid_r && s1_late;
      o_load_refused <= s1_valid_r && s1_refused;
      o_load_applied <= s1_valid_r && s1_loaded;
      o_late_slot    <= s1_slot_r;
    end
  end

  // STAGE 2: NCO ADVANCE AND CODE FETCH
  // The code carry of the advance is taken from the applied state a cycle early, so the 32-bit add
  // is not in series with the chip, window and fetch choice of stage 2.
  stime_t                   s2_time_r;
  slot_state_t              s2_state_r;
  logic                     s2_code_carry_r;
  logic        [CHIP_W-1:0] s2_length_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_slot_r       <= s1_slot_r;
    s2_time_r       <= s1_time_r;
    s2_state_r      <= s1_state;
    s2_status_r     <= s1_status;
    s2_code_carry_r <= add_carry(s1_state.phase.code_frac, s1_state.phase.code_rate);
    s2_length_r     <= s1_length;
  end

  logic                              s2_dump;
  logic                              s2_carr_carry;
  logic       [           4:0]       s2_carr_index;
  chan_cfg_t                         s2_cfg;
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

  always_comb begin
    s2_cfg            = i_chan_cfg[s2_slot_r];
    s2_cfg.dump_chips = s2_length_r;
  end

  mls_lane_nco #(
      .CODE_WORDS(CODE_WORDS)
  ) u_nco (
      .i_state          (s2_state_r),
      .i_code_carry     (s2_code_carry_r),
      .i_status         (s2_status_r),
      .i_cfg            (s2_cfg),
      .i_slot           (s2_slot_r),
      .i_reload_req     (s2_reload),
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

  // DUMP COUNT FOR A NEW LENGTH
  mls_lane_recount u_recount (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_chan_cfg(i_chan_cfg),
      .i_valid   (s2_valid_r),
      .i_slot    (s2_slot_r),
      .i_chip    (s2_next.phase.chip),
      .i_length  (s2_length_r),
      .o_valid   (recount_valid),
      .o_changed (recount_changed),
      .o_dump_pos(recount_dump_pos),
      .o_length  (recount_length),
      .o_slot    (recount_slot)
  );

  logic lane_read;

  assign lane_read = s2_valid_r && s2_fetch_valid;

  // STAGES 3 AND 4: REPLICA, WIPE, ACCUMULATION AND WRITE-BACK
  logic       lane_fetch_valid;
  code_addr_t lane_fetch_addr;
  logic       s4_read_error;
  logic       s4_sample_bad;
  logic       s4_push;
  logic       s4_dump_bad;

  mls_lane_back #(
      .LANE      (LANE),
      .SLOTS_USED(SLOTS_USED),
      .ACC_WIDTH (ACC_WIDTH)
  ) u_back (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_chan_cfg       (i_chan_cfg),
      .i_tmboc_mask     (i_glb_cfg.tmboc_mask),
      .i_sample         (i_sample),
      .i_valid          (s2_valid_r),
      .i_read           (lane_read),
      .i_slot           (s2_slot_r),
      .i_time           (s2_time_r),
      .i_state          (s2_next),
      .i_carr_carry     (s2_carr_carry),
      .i_status         (s2_status_r),
      .i_dump           (s2_dump),
      .i_carr_index     (s2_carr_index),
      .i_arm_frac       (s2_arm_frac),
      .i_arm_mod33      (s2_arm_mod33),
      .i_code_nonzero   (s2_code_nonzero),
      .i_code_bit       (s2_code_bit),
      .i_code_ok        (s2_code_ok),
      .i_sec_bit        (s2_sec_bit),
      .i_sec_ok         (s2_sec_ok),
      .i_fetch_addr     (s2_fetch_addr),
      .i_fetch_own      (s2_fetch_own),
      .i_fetch_sec      (s2_fetch_sec),
      .i_fetch_index    (s2_fetch_index),
      .o_fetch_valid    (lane_fetch_valid),
      .o_fetch_addr     (lane_fetch_addr),
      .i_mem_word       (mem_word),
      .i_mem_pilot_ok   (mem_pilot_ok),
      .i_mem_data_ok    (mem_data_ok),
      .i_reload_flag    (reload_flag),
      .o_wb_valid       (wb_valid),
      .o_wb_slot        (wb_slot),
      .o_wb_state       (wb_state),
      .o_slot           (s4_slot),
      .o_fill_valid     (fill_valid),
      .o_fill_addr      (s4_fill_addr),
      .o_read_error     (s4_read_error),
      .o_sample_bad     (s4_sample_bad),
      .o_push           (s4_push),
      .o_dump_bad       (s4_dump_bad),
      .o_dump_valid     (o_dump_valid),
      .i_dump_pop       (i_dump_pop),
      .o_dump           (o_dump),
      .o_boundary_valid (o_boundary_valid),
      .o_boundary_slot  (o_boundary_slot),
      .o_boundary_sample(o_boundary_sample)
  );

  // CODE MEMORY
  // The fetch is decided behind the NCO advance, so its address is registered and the memory is
  // read a cycle later. The word lands in the write-back stage.
  mls_lane_codemem #(
      .CODE_WORDS  (CODE_WORDS),
      .CODE_READERS(CODE_READERS)
  ) u_codemem (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_lane_valid   (lane_fetch_valid),
      .i_lane_addr    (lane_fetch_addr),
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
      .o_cr_rdata     (o_cr_rdata),
      .o_cr_ok        (o_cr_ok)
  );


  // CONTROL STATE AND SNAPSHOTS
  mls_lane_control #(
      .LANE      (LANE),
      .SLOTS_USED(SLOTS_USED)
  ) u_control (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_tick        (i_tick),
      .i_valid       (s1_valid_r),
      .i_slot        (s1_slot_r),
      .i_snap        (s1_snap_r),
      .i_cfg         (s1_cfg_r),
      .i_state       (s1_state),
      .i_status      (s1_status),
      .i_applied     (s1_applied),
      .i_loaded      (s1_loaded),
      .i_sample      (i_sample),
      .i_band_slip   (i_band_slip),
      .o_status      (s1_status_before),
      .i_fetch_slot  (s2_slot_r),
      .o_fetch_reload(s2_reload),
      .i_wb_slot     (s4_slot),
      .i_sample_bad  (s4_sample_bad),
      .i_push        (s4_push),
      .i_dump_bad    (s4_dump_bad),
      .i_read_error  (s4_read_error),
      .i_ver_reload  (i_verify_reload),
      .o_reload_req  (reload_req),
      .o_reload_flag (reload_flag),
      .i_reload_done (i_reload_done),
      .i_reload_slot (i_reload_slot),
      .i_reload_ok   (i_reload_ok),
      .o_snap_valid  (o_snap_valid),
      .o_snap        (o_snap)
  );

  assign o_reload_req = reload_req;

  logic unused_bits;
  assign unused_bits = ^{i_glb_cfg};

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

  logic s2_code_carry;

  assign s2_code_carry = (33'(s2_state_r.phase.code_frac) + 33'(s2_state_r.phase.code_rate))
                      >= 33'h1_0000_0000;

  // A slot whose state was never loaded holds unknown phases in a four-state simulator, and its
  // carry means nothing, so only known phases are compared.
  property p_code_carry_early;
    @(posedge i_clk) disable iff (!i_rst_n) s2_valid_r && !$isunknown(
        {s2_state_r.phase.code_frac, s2_state_r.phase.code_rate}
    ) |-> (s2_code_carry_r == s2_code_carry);
  endproperty
  a_code_carry_early :
  assert property (p_code_carry_early);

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

  // LOAD REPORTS
  logic [SLOTS-1:0] load_pending_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_pending_r <= '0;
    end else begin
      if (s1_consume) begin
        load_pending_r[s1_slot_r] <= 1'b0;
      end
      if (i_upd_valid) begin
        load_pending_r[i_upd_slot] <= i_upd.load;
      end
    end
  end

  property p_load_report_pending;
    @(posedge i_clk) disable iff (!i_rst_n)
      (s1_valid_r && (s1_loaded || s1_refused)) |-> load_pending_r[s1_slot_r];
  endproperty
  a_load_report_pending :
  assert property (p_load_report_pending);

  property p_load_reported;
    @(posedge i_clk) disable iff (!i_rst_n)
      (s1_consume && load_pending_r[s1_slot_r]) |-> (s1_loaded != s1_refused);
  endproperty
  a_load_reported :
  assert property (p_load_reported);

  property p_load_applied_or_refused;
    @(posedge i_clk) disable iff (!i_rst_n) !(o_load_applied && o_load_refused);
  endproperty
  a_load_applied_or_refused :
  assert property (p_load_applied_or_refused);

  // DUMP COUNT
  property p_recount_slot;
    @(posedge i_clk) disable iff (!i_rst_n)
      recount_valid |-> (s1_valid_r && (recount_slot == s1_slot_r));
  endproperty
  a_recount_slot :
  assert property (p_recount_slot);

  property p_count_below_length;
    @(posedge i_clk) disable iff (!i_rst_n)
      s1_valid_r && (s1_status.state != ST_IDLE) && (s1_length != '0)
      && !$isunknown(
        {s1_state.dump_pos, s1_length}
    ) |-> (s1_state.dump_pos < s1_length);
  endproperty
  a_count_below_length :
  assert property (p_count_below_length);

  // The register block applies a set two cycles after the boundary pulse, in cycle s+L+7 where the
  // recount reads the length, so a set applied at its boundary is counted from the slot's next pass.
  property p_boundary_pulse_cycle;
    @(posedge i_clk) disable iff (!i_rst_n)
      s2_valid_r && s2_dump |-> ##3 (o_boundary_valid && (o_boundary_slot == $past(
        s2_slot_r, 3
    )));
  endproperty
  a_boundary_pulse_cycle :
  assert property (p_boundary_pulse_cycle);

  initial begin
    assert (LANE + SLOTS_USED + 4 < FRAME_CYCLES)
    else $error("the last slot must be written back inside its frame");
  end
`endif

endmodule

// Applies a slot's pending update (state load, rates, code step, status) ahead of its sample.
module mls_lane_apply
  import mls_pkg::*;
  import mls_lane_pkg::*;
(
    input  slot_state_t               i_state,
    input  chan_status_t              i_status,
    input  chan_cfg_t                 i_cfg,
    input  logic                      i_due,
    input  logic                      i_late,
    input  pend_update_t              i_update,
    input  logic                      i_load_ready,
    input  logic                      i_jump_ready,
    input  logic         [      31:0] i_jump_cm_state,
    input  logic         [      31:0] i_jump_cl_state,
    input  logic         [      19:0] i_jump_cl_count,
    input  logic         [CHIP_W-1:0] i_load_dump_pos,
    input  logic         [CHIP_W-1:0] i_length,         // dump length of the slot's count
    input  logic                      i_recount,        // new dump length since the last pass
    input  logic         [CHIP_W-1:0] i_recount_pos,
    input  cache_word_t  [WINDOW-1:0] i_load_words,
    input  sec_bit_t     [WINDOW-1:0] i_load_sec,
    input  sec_bit_t     [WINDOW-1:0] i_shift_sec,
    output slot_state_t               o_state,
    output chan_status_t              o_status,
    output logic                      o_consume,
    output logic                      o_loaded,
    output logic                      o_late,
    output logic                      o_refused,
    output logic         [CHIP_W-1:0] o_length
);

  // TIMING OF THE UPDATE
  logic is_l2c;
  logic use_update;
  logic step_missed;  // L2C step whose jumps were not requested in time

  assign is_l2c      = i_cfg.signal_type == SIG_L2C;
  assign o_refused   = i_due && i_update.load && (i_late || !i_load_ready);
  assign use_update  = i_due && !o_refused;
  assign step_missed = is_l2c && i_update.step && !i_jump_ready;
  assign o_consume   = i_due;
  assign o_loaded    = use_update && i_update.load;
  assign o_late      = use_update && (i_late || step_missed);

  // DUMP LENGTH
  // A load counts under the set read with its remainder, every other pass under the slot's own
  // length, so a set that lands between passes never meets a count it was not taken for.
  assign o_length    = o_loaded ? i_cfg.dump_chips : i_length;

  // STATE LOAD, SYNC SHIFT AND RATES
  slot_state_t loaded;
  logic        sync_shift;
  logic        word_signal;

  assign word_signal = word_code(i_cfg.signal_type);
  assign sync_shift = use_update && !i_update.load && i_update.status.sync && !i_status.sync
                   && word_signal;

  always_comb begin
    loaded = i_state;
    if (i_recount) begin
      loaded.dump_pos = i_recount_pos;
    end
    if (o_loaded) begin
      loaded.phase         = i_update.phase;
      loaded.dump_pos      = i_load_dump_pos;
      loaded.cl_prev       = 1'b0;
      loaded.cl_prev_valid = 1'b0;
      loaded.words         = i_load_words;
      loaded.sec           = i_load_sec;
      loaded.acc           = '0;
      loaded.bad           = 1'b0;
      loaded.parity        = 1'b0;
      loaded.reload        = 1'b0;
      loaded.saturated     = 1'b0;
    end
    if (sync_shift) begin
      loaded.phase.sec_index =
          sec_add(i_state.phase.sec_index, i_update.phase.sec_index, i_cfg.sec_len);
      loaded.sec = i_shift_sec;
    end
    if (use_update && i_update.set_rates) begin
      loaded.phase.carr_rate = i_update.carr_rate;
      loaded.phase.code_rate = i_update.code_rate;
    end
  end

  // CODE STEP
  localparam int unsigned SUM_W = 37;
  localparam int unsigned WIDE_W = CHIP_W + 2;

  logic signed  [       SUM_W-1:0] step_sum;
  logic signed  [ STEP_CHIP_W-1:0] chip_delta;
  logic signed  [      WIDE_W-1:0] chip_wide;
  logic signed  [      WIDE_W-1:0] dump_wide;
  logic signed  [             7:0] mod33_wide;
  logic                            stepping;
  logic                            wrap_down;
  logic                            wrap_up;
  window_addr_t                    old_window;
  logic         [WORD_INDEX_W-1:0] new_word;
  logic signed  [      WIDE_W-1:0] span;

  assign span = is_l2c ? $signed({1'b0, i_cfg.code_len, 1'b0}) : $signed({2'b00, i_cfg.code_len});
  assign stepping = use_update && i_update.step && !step_missed;
  assign step_sum = $signed(
      {5'b00000, loaded.phase.code_frac}
  ) + $signed(
      {{(SUM_W - 36) {i_update.step_sixteenths[7]}}, i_update.step_sixteenths, 28'd0}
  );
  assign chip_delta = step_sum[SUM_W-1:32];
  assign chip_wide = $signed({2'b00, loaded.phase.chip}) + WIDE_W'(chip_delta);
  assign dump_wide = $signed({2'b00, loaded.dump_pos}) + WIDE_W'(chip_delta);
  assign mod33_wide = $signed({2'b00, loaded.phase.chip_mod33}) + 8'(chip_delta);
  assign wrap_down = chip_wide < 0;
  assign wrap_up = chip_wide >= span;
  assign old_window = window_of(
      loaded.phase.chip, loaded.phase.sec_index, i_cfg.code_len, i_cfg.sec_len
  );

  always_comb begin
    o_state  = loaded;
    new_word = '0;
    if (stepping) begin
      o_state.phase.code_frac = step_sum[31:0];

      if (wrap_down) begin
        o_state.phase.chip      = CHIP_W'(chip_wide + span);
        o_state.phase.epoch     = loaded.phase.epoch - EPOCH_W'(1);
        o_state.phase.sec_index = sec_prev(loaded.phase.sec_index, i_cfg.sec_len);
        o_state.sec[WIN_NEXT]   = loaded.sec[WIN_CUR];
        o_state.sec[WIN_CUR]    = loaded.sec[WIN_PREV];
        o_state.sec[WIN_PREV]   = '0;
      end else if (wrap_up) begin
        o_state.phase.chip      = CHIP_W'(chip_wide - span);
        o_state.phase.epoch     = loaded.phase.epoch + EPOCH_W'(1);
        o_state.phase.sec_index = sec_next(loaded.phase.sec_index, i_cfg.sec_len);
        o_state.sec[WIN_PREV]   = loaded.sec[WIN_CUR];
        o_state.sec[WIN_CUR]    = loaded.sec[WIN_NEXT];
        o_state.sec[WIN_NEXT]   = '0;
      end else begin
        o_state.phase.chip = CHIP_W'(chip_wide);
      end

      if (mod33_wide < 0) begin
        o_state.phase.chip_mod33 = 6'(mod33_wide + 8'sd33);
      end else if (mod33_wide >= 8'sd33) begin
        o_state.phase.chip_mod33 = 6'(mod33_wide - 8'sd33);
      end else begin
        o_state.phase.chip_mod33 = 6'(mod33_wide);
      end

      if (dump_wide < 0) begin
        o_state.dump_pos = CHIP_W'(dump_wide + $signed({2'b00, o_length}));
      end else if (dump_wide >= $signed({2'b00, o_length})) begin
        o_state.dump_pos = CHIP_W'(dump_wide - $signed({2'b00, o_length}));
      end else begin
        o_state.dump_pos = CHIP_W'(dump_wide);
      end

      // recentre the word window on the stepped chip
      new_word = word_of(o_state.phase.chip);
      if (!is_l2c && (new_word != old_window.word[WIN_CUR])) begin
        if (new_word == old_window.word[WIN_NEXT]) begin
          o_state.words[WIN_PREV] = loaded.words[WIN_CUR];
          o_state.words[WIN_CUR]  = loaded.words[WIN_NEXT];
          o_state.words[WIN_NEXT] = '0;
        end else begin
          o_state.words[WIN_NEXT] = loaded.words[WIN_CUR];
          o_state.words[WIN_CUR]  = loaded.words[WIN_PREV];
          o_state.words[WIN_PREV] = '0;
        end
      end
    end

    // the jumps already hold the step of a load that carries one
    if (is_l2c && (stepping || o_loaded)) begin
      o_state.phase.cm_state = i_jump_cm_state;
      o_state.phase.cl_state = i_jump_cl_state;
      o_state.phase.cl_count = i_jump_cl_count;
      o_state.cl_prev        = 1'b0;
      o_state.cl_prev_valid  = 1'b0;
    end
  end

  // STATUS COPY
  assign o_status = use_update ? i_update.status : i_status;

  logic unused_bits;
  assign unused_bits = ^{step_sum[31:0], old_window.sec, i_cfg, i_update.apply};

endmodule

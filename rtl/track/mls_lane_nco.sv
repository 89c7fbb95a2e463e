// Arm phases, chip selection and the per-sample NCO advance of one slot.
module mls_lane_nco
  import mls_pkg::*;
  import mls_lane_pkg::*;
#(
    parameter int unsigned CODE_WORDS = 32
) (
    input  slot_state_t                         i_state,
    input  logic                                i_code_carry,  // carry of code_frac + code_rate
    input  chan_status_t                        i_status,
    input  chan_cfg_t                           i_cfg,
    input  logic         [    SLOT_W-1:0]       i_slot,
    input  logic                                i_reload_req,
    input  logic                                i_load_fetch_need,
    input  code_addr_t                          i_load_fetch_addr,
    output slot_state_t                         o_state,
    output logic                                o_carr_carry,
    output logic                                o_dump,
    output logic         [           4:0]       o_carr_index,
    output logic         [PILOT_ARMS-1:0][31:0] o_arm_frac,
    output logic         [PILOT_ARMS-1:0][ 5:0] o_arm_mod33,
    output logic         [      ARMS-1:0]       o_code_nonzero,
    output logic         [      ARMS-1:0]       o_code_bit,
    output logic         [      ARMS-1:0]       o_code_ok,
    output logic                                o_sec_bit,
    output logic                                o_sec_ok,
    output logic                                o_fetch_valid,
    output code_addr_t                          o_fetch_addr,
    output logic                                o_fetch_own,
    output logic                                o_fetch_sec,
    output logic         [           1:0]       o_fetch_index
);

  localparam int unsigned OFFSET_W = 5;

  chan_phase_t phase;
  logic        word_signal;
  logic        active;
  logic        fetching;  // ERROR stops fetches and with them the reload requests

  assign phase = i_state.phase;
  assign word_signal = word_code(i_cfg.signal_type);
  assign active = i_status.state != ST_IDLE;
  assign fetching = active && (i_status.state != ST_ERROR);

  // ARM PHASES, VE E P L VL
  logic [PILOT_ARMS-1:0][OFFSET_W-1:0] offset;
  logic [PILOT_ARMS-1:0]               lead;
  logic [PILOT_ARMS-1:0]               moved;  // carry or borrow into the next chip

  always_comb begin
    offset = {
      OFFSET_W'(i_cfg.arm_s2),
      OFFSET_W'(i_cfg.arm_s1),
      OFFSET_W'(0),
      OFFSET_W'(i_cfg.arm_s1),
      OFFSET_W'(i_cfg.arm_s2)
    };
    lead = 5'b00011;
  end

  always_comb begin
    logic [32:0] sum;
    for (int a = 0; a < int'(PILOT_ARMS); a++) begin
      if (lead[a]) begin
        sum = {1'b0, phase.code_frac} + {offset[a], 28'd0};
      end else begin
        sum = {1'b0, phase.code_frac} - {offset[a], 28'd0};
      end
      o_arm_frac[a] = sum[31:0];
      moved[a]      = sum[32];
    end
  end

  // CHIP SELECTION
  logic [CHIP_W-1:0] last_chip;
  logic [       4:0] last_bit;
  logic              at_first;
  logic              at_last;
  logic [       4:0] position;
  logic [       5:0] mod33_up;
  logic [       5:0] mod33_down;

  assign last_chip  = i_cfg.code_len - CHIP_W'(1);
  assign last_bit   = last_chip[4:0];
  assign at_first   = phase.chip == '0;
  assign at_last    = phase.chip == last_chip;
  assign position   = phase.chip[4:0];
  assign mod33_up   = (phase.chip_mod33 == 6'd32) ? 6'd0 : phase.chip_mod33 + 6'd1;
  assign mod33_down = (phase.chip_mod33 == 6'd0) ? 6'd32 : phase.chip_mod33 - 6'd1;

  logic source_unused;

  always_comb begin
    cache_word_t source;
    logic [4:0] bit_index;
    for (int a = 0; a < int'(PILOT_ARMS); a++) begin
      if (!moved[a]) begin
        source         = i_state.words[WIN_CUR];
        bit_index      = position;
        o_arm_mod33[a] = phase.chip_mod33;
      end else if (lead[a]) begin
        source         = (at_last || (position == 5'd31)) ? i_state.words[WIN_NEXT]
                                                          : i_state.words[WIN_CUR];
        bit_index = (at_last || (position == 5'd31)) ? 5'd0 : position + 5'd1;
        o_arm_mod33[a] = mod33_up;
      end else begin
        source         = (at_first || (position == 5'd0)) ? i_state.words[WIN_PREV]
                                                          : i_state.words[WIN_CUR];
        bit_index = at_first ? last_bit : position - 5'd1;
        o_arm_mod33[a] = mod33_down;
      end

      if (word_signal) begin
        o_code_nonzero[a] = 1'b1;
        o_code_bit[a]     = source.word.pilot[bit_index];
        o_code_ok[a]      = source.valid && source.pilot_ok;
      end else begin
        // CL chips sit at odd composite chips. The CL chip before a state load is unknown, so the
        // lagging arm reads zero until the next CL chip.
        if (!moved[a]) begin
          o_code_nonzero[a] = phase.chip[0];
        end else if (lead[a]) begin
          o_code_nonzero[a] = !phase.chip[0];
        end else begin
          o_code_nonzero[a] = !phase.chip[0] && i_state.cl_prev_valid;
        end
        o_code_bit[a] = (moved[a] && !lead[a]) ? i_state.cl_prev : phase.cl_state[0];
        o_code_ok[a]  = 1'b1;
      end
    end

    source_unused = source.data_ok;

    if (word_signal) begin
      o_code_nonzero[ARM_DATA] = 1'b1;
      o_code_bit[ARM_DATA]     = i_state.words[WIN_CUR].word.data[position];
      o_code_ok[ARM_DATA]      = i_state.words[WIN_CUR].valid && i_state.words[WIN_CUR].data_ok;
    end else begin
      o_code_nonzero[ARM_DATA] = !phase.chip[0];
      o_code_bit[ARM_DATA]     = phase.cm_state[0];
      o_code_ok[ARM_DATA]      = 1'b1;
    end
  end

  assign o_sec_bit    = i_state.sec[WIN_CUR].value;
  assign o_sec_ok     = i_state.sec[WIN_CUR].valid && i_state.sec[WIN_CUR].ok;
  assign o_carr_index = phase.carr_frac[31:27];

  // LFSR STEPS
  logic [31:0] cm_next;
  logic [31:0] cl_next;
  logic        unused_cm_chip;
  logic        unused_cl_chip;
  logic        unused_cm_pilot;
  logic        unused_cm_data;
  logic        unused_cl_pilot;
  logic        unused_cl_data;

  logic        unused_cm_pilot_double;
  logic        unused_cm_data_double;
  logic        unused_cl_pilot_double;
  logic        unused_cl_data_double;

  mls_code_gen u_cm_lfsr (
      .i_frac        (32'd0),
      .i_chip_mod33  (6'd0),
      .i_tmboc_mask  (33'd0),
      .i_e1          (1'b0),
      .i_pilot_bit   (1'b0),
      .i_data_bit    (1'b0),
      .o_pilot_neg   (unused_cm_pilot),
      .o_data_neg    (unused_cm_data),
      .o_pilot_double(unused_cm_pilot_double),
      .o_data_double (unused_cm_data_double),
      .i_lfsr_state  (phase.cm_state),
      .i_lfsr_taps   (i_cfg.cm_taps),
      .o_lfsr_next   (cm_next),
      .o_lfsr_chip   (unused_cm_chip)
  );

  mls_code_gen u_cl_lfsr (
      .i_frac        (32'd0),
      .i_chip_mod33  (6'd0),
      .i_tmboc_mask  (33'd0),
      .i_e1          (1'b0),
      .i_pilot_bit   (1'b0),
      .i_data_bit    (1'b0),
      .o_pilot_neg   (unused_cl_pilot),
      .o_data_neg    (unused_cl_data),
      .o_pilot_double(unused_cl_pilot_double),
      .o_data_double (unused_cl_data_double),
      .i_lfsr_state  (phase.cl_state),
      .i_lfsr_taps   (i_cfg.cl_taps),
      .o_lfsr_next   (cl_next),
      .o_lfsr_chip   (unused_cl_chip)
  );

  // ADVANCE
  logic [      32:0] carr_sum;
  logic [      32:0] code_sum;
  logic [  CHIP_W:0] code_span;
  logic [CHIP_W-1:0] chip_up;
  logic              carry;
  logic              wrap;
  logic              dump_wrap;

  assign carr_sum = {1'b0, phase.carr_frac} + {1'b0, phase.carr_rate};
  assign code_sum = {1'b0, phase.code_frac} + {1'b0, phase.code_rate};
  assign carry = i_code_carry;
  assign code_span = word_signal ? {1'b0, i_cfg.code_len} : {i_cfg.code_len, 1'b0};
  assign chip_up = phase.chip + CHIP_W'(1);
  assign wrap = {1'b0, chip_up} == code_span;
  assign dump_wrap = (i_state.dump_pos + CHIP_W'(1)) == i_cfg.dump_chips;
  assign o_dump = carry && dump_wrap && active;
  assign o_carr_carry = carr_sum[32];

  always_comb begin
    // The cycle count is left for the next stage, which adds the registered carry.
    o_state = i_state;
    o_state.phase.carr_frac = carr_sum[31:0];
    o_state.phase.code_frac = code_sum[31:0];
    if (carry) begin
      o_state.phase.chip       = wrap ? '0 : chip_up;
      o_state.phase.chip_mod33 = mod33_up;
      o_state.dump_pos         = dump_wrap ? '0 : i_state.dump_pos + CHIP_W'(1);
      if (wrap) begin
        o_state.phase.epoch     = phase.epoch + EPOCH_W'(1);
        o_state.phase.sec_index = sec_next(phase.sec_index, i_cfg.sec_len);
        o_state.sec[WIN_PREV]   = i_state.sec[WIN_CUR];
        o_state.sec[WIN_CUR]    = i_state.sec[WIN_NEXT];
        o_state.sec[WIN_NEXT]   = '0;
      end
      if (word_signal && (wrap || (chip_up[4:0] == 5'd0))) begin
        o_state.words[WIN_PREV] = i_state.words[WIN_CUR];
        o_state.words[WIN_CUR]  = i_state.words[WIN_NEXT];
        o_state.words[WIN_NEXT] = '0;
      end
      if (!word_signal && phase.chip[0]) begin
        o_state.cl_prev = phase.cl_state[0];
        o_state.cl_prev_valid = 1'b1;
        o_state.phase.cm_state = wrap ? i_cfg.cm_init : cm_next;
        if (phase.cl_count + 20'd1 == i_cfg.cl_len) begin
          o_state.phase.cl_state = i_cfg.cl_init;
          o_state.phase.cl_count = '0;
        end else begin
          o_state.phase.cl_state = cl_next;
          o_state.phase.cl_count = phase.cl_count + 20'd1;
        end
      end
    end
  end

  // CODE FETCH FOR THE ADVANCED WINDOW
  // Both windows are formed from the registered state, and the carry only selects between them.
  logic         [     CHIP_W-1:0] chip_moved;
  logic         [SEC_INDEX_W-1:0] sec_moved;
  window_addr_t                   window_held;
  window_addr_t                   window_moved;
  window_addr_t                   window;
  logic         [     WINDOW-1:0] word_need;
  logic         [     WINDOW-1:0] sec_need;

  assign chip_moved = wrap ? '0 : chip_up;
  assign sec_moved = wrap ? sec_next(phase.sec_index, i_cfg.sec_len) : phase.sec_index;
  assign window_held = window_of(phase.chip, phase.sec_index, i_cfg.code_len, i_cfg.sec_len);
  assign window_moved = window_of(chip_moved, sec_moved, i_cfg.code_len, i_cfg.sec_len);
  assign window = carry ? window_moved : window_held;

  always_comb begin
    for (int k = 0; k < int'(WINDOW); k++) begin
      word_need[k] = !o_state.words[k].valid
                  || (!(o_state.words[k].pilot_ok && o_state.words[k].data_ok) && !i_reload_req);
      sec_need[k] = !o_state.sec[k].valid || (!o_state.sec[k].ok && !i_reload_req);
    end
  end

  always_comb begin
    o_fetch_valid     = 1'b0;
    o_fetch_own       = 1'b1;
    o_fetch_sec       = 1'b0;
    o_fetch_index     = 2'(WIN_CUR);
    o_fetch_addr.slot = i_slot;
    o_fetch_addr.word = window.word[WIN_CUR];
    if (word_signal && fetching && (word_need != '0)) begin
      o_fetch_valid = 1'b1;
      if (word_need[WIN_CUR]) begin
        o_fetch_index = 2'(WIN_CUR);
      end else if (word_need[WIN_NEXT]) begin
        o_fetch_index = 2'(WIN_NEXT);
      end else begin
        o_fetch_index = 2'(WIN_PREV);
      end
      o_fetch_addr.word = window.word[o_fetch_index];
    end else if (word_signal && fetching && (sec_need != '0)) begin
      o_fetch_valid = 1'b1;
      o_fetch_sec   = 1'b1;
      if (sec_need[WIN_CUR]) begin
        o_fetch_index = 2'(WIN_CUR);
      end else if (sec_need[WIN_NEXT]) begin
        o_fetch_index = 2'(WIN_NEXT);
      end else begin
        o_fetch_index = 2'(WIN_PREV);
      end
      o_fetch_addr.word = WORD_INDEX_W'(CODE_WORDS) + WORD_INDEX_W'(window.sec[o_fetch_index] >> 6);
    end else if (i_load_fetch_need) begin
      o_fetch_valid = 1'b1;
      o_fetch_own   = 1'b0;
      o_fetch_addr  = i_load_fetch_addr;
    end
  end

  logic unused_bits;
  assign unused_bits = ^{unused_cm_chip, unused_cl_chip, unused_cm_pilot, unused_cm_data,
                         unused_cl_pilot, unused_cl_data, i_status.slip, i_status.sync,
                         i_status.sec_invert, source_unused, phase.carr_cycles, code_sum[32],
                         i_cfg};

endmodule

// Slot state, cache entries and window arithmetic of the correlator lanes.
package mls_lane_pkg;
  import mls_pkg::*;

  // SIZES
  localparam int unsigned WINDOW = 3;  // previous, current and next entry
  localparam int unsigned WIN_PREV = 0;
  localparam int unsigned WIN_CUR = 1;
  localparam int unsigned WIN_NEXT = 2;
  localparam int unsigned PILOT_ARMS = 5;
  localparam int unsigned ARM_DATA = 5;
  localparam int unsigned ARM_PROMPT = 2;
  localparam int unsigned ACC_STORE_W = 32;
  localparam int unsigned WIPE_W = 10;  // |I c + Q s| <= 330
  localparam int unsigned STEP_CHIP_W = 5;  // -8..+8 chips from a step
  localparam int unsigned SEC_INDEX_W = 11;
  localparam int unsigned WORD_INDEX_W = 9;

  // CACHE ENTRIES
  typedef struct packed {
    logic       valid;
    logic       pilot_ok;  // parity of the pilot half
    logic       data_ok;
    code_word_t word;
  } cache_word_t;

  typedef struct packed {
    logic valid;
    logic ok;
    logic value;
  } sec_bit_t;

  typedef struct packed {
    logic [WINDOW-1:0][WORD_INDEX_W-1:0] word;
    logic [WINDOW-1:0][SEC_INDEX_W-1:0]  sec;
  } window_addr_t;

  // SLOT STATE, ONE RAM WORD PER SLOT
  typedef struct packed {
    chan_phase_t                      phase;
    logic [CHIP_W-1:0]                dump_pos;       // chip index modulo DUMP_CHIPS
    logic                             cl_prev;        // CL chip before the current one
    logic                             cl_prev_valid;  // cleared by a state load
    cache_word_t [WINDOW-1:0]         words;
    sec_bit_t [WINDOW-1:0]            sec;
    logic [ACCS-1:0][ACC_STORE_W-1:0] acc;
    logic                             bad;
    logic                             parity;
    logic                             reload;         // reload pending at a sample of it
    logic                             saturated;
  } slot_state_t;

  // REPLICA VALUE
  typedef struct packed {
    logic nonzero;
    logic negative;
    logic doubled;   // E1 level of magnitude 2
  } replica_t;

  // SIGNALS WITH CODE WORDS
  // E1 channels use the L1C code words, window, secondary table and sync shift.
  function automatic logic word_code(input signal_e signal_type);
    return (signal_type == SIG_L1C) || (signal_type == SIG_E1);
  endfunction

  // WINDOW ARITHMETIC
  function automatic logic [WORD_INDEX_W-1:0] last_word(input logic [CHIP_W-1:0] code_len);
    logic [CHIP_W-1:0] last_chip;
    last_chip = code_len - CHIP_W'(1);
    return WORD_INDEX_W'(last_chip >> 5);
  endfunction

  function automatic logic [WORD_INDEX_W-1:0] word_of(input logic [CHIP_W-1:0] chip);
    return WORD_INDEX_W'(chip >> 5);
  endfunction

  function automatic logic [SEC_INDEX_W-1:0] sec_prev(input logic [SEC_INDEX_W-1:0] index,
                                                      input logic [SEC_INDEX_W-1:0] sec_len);
    logic [SEC_INDEX_W-1:0] result;
    if (sec_len == '0) begin
      result = '0;
    end else if (index == '0) begin
      result = sec_len - SEC_INDEX_W'(1);
    end else begin
      result = index - SEC_INDEX_W'(1);
    end
    return result;
  endfunction

  function automatic logic [SEC_INDEX_W-1:0] sec_next(input logic [SEC_INDEX_W-1:0] index,
                                                      input logic [SEC_INDEX_W-1:0] sec_len);
    logic [SEC_INDEX_W-1:0] result;
    if ((sec_len == '0) || (index + SEC_INDEX_W'(1) == sec_len)) begin
      result = '0;
    end else begin
      result = index + SEC_INDEX_W'(1);
    end
    return result;
  endfunction

  function automatic logic [SEC_INDEX_W-1:0] sec_add(input logic [SEC_INDEX_W-1:0] index,
                                                     input logic [SEC_INDEX_W-1:0] shift,
                                                     input logic [SEC_INDEX_W-1:0] sec_len);
    logic [SEC_INDEX_W:0] sum;
    sum = {1'b0, index} + {1'b0, shift};
    if (sec_len == '0) begin
      sum = '0;
    end else if (sum >= {1'b0, sec_len}) begin
      sum = sum - {1'b0, sec_len};
    end
    return SEC_INDEX_W'(sum);
  endfunction

  function automatic window_addr_t window_of(
      input logic [CHIP_W-1:0] chip, input logic [SEC_INDEX_W-1:0] sec_index,
      input logic [CHIP_W-1:0] code_len, input logic [SEC_INDEX_W-1:0] sec_len);
    window_addr_t                    result;
    logic         [WORD_INDEX_W-1:0] cur;
    logic         [WORD_INDEX_W-1:0] last;
    cur = word_of(chip);
    last = last_word(code_len);
    result.word[WIN_CUR] = cur;
    result.word[WIN_PREV] = (cur == '0) ? last : cur - WORD_INDEX_W'(1);
    result.word[WIN_NEXT] = (cur == last) ? '0 : cur + WORD_INDEX_W'(1);
    result.sec[WIN_CUR] = sec_index;
    result.sec[WIN_PREV] = sec_prev(sec_index, sec_len);
    result.sec[WIN_NEXT] = sec_next(sec_index, sec_len);
    return result;
  endfunction

  // Carry out of a 32-bit add as a five-level tree of generate and propagate pairs, written out so
  // that synthesis does not take it from the ripple chain of a full sum.
  function automatic logic add_carry(input logic [31:0] a, input logic [31:0] b);
    logic [31:0] generate_bits;
    logic [31:0] propagate_bits;
    generate_bits  = a & b;
    propagate_bits = a | b;
    for (int level = 1; level <= 5; level++) begin
      for (int i = 0; i < (32 >> level); i++) begin
        generate_bits[i]  = generate_bits[2*i+1] | (propagate_bits[2*i+1] & generate_bits[2*i]);
        propagate_bits[i] = propagate_bits[2*i+1] & propagate_bits[2*i];
      end
    end
    return generate_bits[0];
  endfunction

  function automatic logic sec_value(input code_word_t word, input logic [5:0] position);
    logic [63:0] bits;
    bits = {word.pilot, word.data};
    return bits[position];
  endfunction

  function automatic logic sec_ok(input logic pilot_ok, input logic data_ok,
                                  input logic pilot_half);
    return pilot_half ? pilot_ok : data_ok;
  endfunction

endpackage

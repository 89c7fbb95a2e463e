// Pending-update registers of one lane with the state-load prefetch.
module mls_lane_pending
  import mls_pkg::*;
  import mls_lane_pkg::*;
#(
    parameter int unsigned CODE_WORDS = 32
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  chan_cfg_t                      i_chan_cfg       [SLOTS],
    input  logic                           i_code_change    [SLOTS],
    input  logic                           i_upd_valid,
    input  logic         [     SLOT_W-1:0] i_upd_slot,
    input  pend_update_t                   i_upd,
    output logic         [      SLOTS-1:0] o_load_pending,
    input  logic         [     SLOT_W-1:0] i_ahead_slot,
    input  stime_t                         i_ahead_time,
    input  logic         [     SLOT_W-1:0] i_early_slot,
    input  stime_t                         i_time,
    output logic                           o_early_due,
    output logic                           o_early_late,
    input  logic         [     SLOT_W-1:0] i_read_slot,
    input  logic                           i_consume,
    output logic                           o_pending,
    output pend_update_t                   o_update,
    output logic                           o_load_ready,
    output logic         [     CHIP_W-1:0] o_load_dump_pos,
    output cache_word_t  [     WINDOW-1:0] o_load_words,
    output sec_bit_t     [     WINDOW-1:0] o_load_sec,
    input  logic         [SEC_INDEX_W-1:0] i_read_sec_index,
    output sec_bit_t     [     WINDOW-1:0] o_shift_sec,
    input  logic                           i_fetch_valid,
    input  logic         [     SLOT_W-1:0] i_fetch_slot,
    input  logic         [SEC_INDEX_W-1:0] i_fetch_sec_index,
    input  logic                           i_fetch_synced,
    output logic                           o_fetch_need,
    output code_addr_t                     o_fetch_addr,
    input  logic                           i_fill_valid,
    input  logic         [     SLOT_W-1:0] i_fill_slot,
    input  code_addr_t                     i_fill_addr,
    input  code_word_t                     i_fill_word,
    input  logic                           i_fill_pilot_ok,
    input  logic                           i_fill_data_ok
);

  localparam int unsigned REM_W = 2 * CHIP_W;
  localparam int unsigned COUNT_W = $clog2(CHIP_W + 1);

  // PER-SLOT REGISTERS, PACKED SO THAT THEY STAY FLOPS
  logic         [SLOTS-1:0]                  valid_r;
  pend_update_t [SLOTS-1:0]                  update_r;
  cache_word_t  [SLOTS-1:0][     WINDOW-1:0] words_r;
  sec_bit_t     [SLOTS-1:0][     WINDOW-1:0] sec_r;
  logic         [SLOTS-1:0][     CHIP_W-1:0] rem_r;
  logic         [SLOTS-1:0][    COUNT_W-1:0] count_r;  // remainder steps still to run
  logic         [SLOTS-1:0][     CHIP_W-1:0] length_r;  // dump length of the previous cycle
  sec_bit_t     [SLOTS-1:0][     WINDOW-1:0] shift_sec_r;  // secondary bits after the sync shift
  logic         [SLOTS-1:0][SEC_INDEX_W-1:0] shift_base_r;  // lane index they were fetched for

  // WINDOWS OF THE FETCH AND FILL SLOTS
  window_addr_t                              fetch_window;
  window_addr_t                              fill_window;
  pend_update_t                              fetch_update;
  pend_update_t                              fill_update;

  assign fetch_update = update_r[i_fetch_slot];
  assign fill_update = update_r[i_fill_slot];
  assign fetch_window = window_of(
      fetch_update.phase.chip,
      fetch_update.phase.sec_index,
      i_chan_cfg[i_fetch_slot].code_len,
      i_chan_cfg[i_fetch_slot].sec_len
  );
  assign fill_window = window_of(
      fill_update.phase.chip,
      fill_update.phase.sec_index,
      i_chan_cfg[i_fill_slot].code_len,
      i_chan_cfg[i_fill_slot].sec_len
  );

  function automatic logic [WORD_INDEX_W-1:0] sec_word(input logic [SEC_INDEX_W-1:0] index);
    return WORD_INDEX_W'(CODE_WORDS) + WORD_INDEX_W'(index >> 6);
  endfunction

  // SYNC SHIFT PREFETCH
  // The bits for the shifted index are fetched against the slot's own index, and fetched again
  // when an epoch boundary moves that index before the update applies.
  logic                           fetch_shift;
  logic                           fill_shift;
  logic                           shift_current;
  logic         [SEC_INDEX_W-1:0] fill_shift_base;
  window_addr_t                   shift_window;
  window_addr_t                   fill_shift_window;
  logic         [     WINDOW-1:0] shift_have;
  logic                           fetch_words;
  logic                           fill_words;

  assign fetch_words = word_code(i_chan_cfg[i_fetch_slot].signal_type);
  assign fill_words = word_code(i_chan_cfg[i_fill_slot].signal_type);
  assign fetch_shift = i_fetch_valid && valid_r[i_fetch_slot] && !i_fetch_synced
                    && !fetch_update.load && fetch_update.status.sync
                    && fetch_words
                    && (i_chan_cfg[i_fetch_slot].sec_len != '0);
  assign fill_shift = valid_r[i_fill_slot] && !fill_update.load && fill_update.status.sync
                   && fill_words
                   && (i_chan_cfg[i_fill_slot].sec_len != '0);
  assign shift_current = shift_base_r[i_fetch_slot] == i_fetch_sec_index;
  assign fill_shift_base = shift_base_r[i_fill_slot];
  assign shift_window = window_of(
      '0,
      sec_add(
          i_fetch_sec_index, fetch_update.phase.sec_index, i_chan_cfg[i_fetch_slot].sec_len
      ),
      i_chan_cfg[i_fetch_slot].code_len,
      i_chan_cfg[i_fetch_slot].sec_len
  );
  assign fill_shift_window = window_of(
      '0,
      sec_add(
          fill_shift_base, fill_update.phase.sec_index, i_chan_cfg[i_fill_slot].sec_len
      ),
      i_chan_cfg[i_fill_slot].code_len,
      i_chan_cfg[i_fill_slot].sec_len
  );

  always_comb begin
    for (int k = 0; k < int'(WINDOW); k++) begin
      shift_have[k] = shift_current && shift_sec_r[i_fetch_slot][k].valid;
    end
  end

  // PREFETCH REQUEST
  logic fetch_load;

  assign fetch_load = valid_r[i_fetch_slot] && fetch_update.load && fetch_words;

  always_comb begin
    o_fetch_need = 1'b0;
    o_fetch_addr.slot = i_fetch_slot;
    o_fetch_addr.word = '0;
    if (fetch_load) begin
      if (!words_r[i_fetch_slot][WIN_CUR].valid) begin
        o_fetch_need = 1'b1;
        o_fetch_addr.word = fetch_window.word[WIN_CUR];
      end else if (!words_r[i_fetch_slot][WIN_NEXT].valid) begin
        o_fetch_need = 1'b1;
        o_fetch_addr.word = fetch_window.word[WIN_NEXT];
      end else if (!words_r[i_fetch_slot][WIN_PREV].valid) begin
        o_fetch_need = 1'b1;
        o_fetch_addr.word = fetch_window.word[WIN_PREV];
      end else if (!sec_r[i_fetch_slot][WIN_CUR].valid) begin
        o_fetch_need = 1'b1;
        o_fetch_addr.word = sec_word(fetch_window.sec[WIN_CUR]);
      end else if (!sec_r[i_fetch_slot][WIN_NEXT].valid) begin
        o_fetch_need = 1'b1;
        o_fetch_addr.word = sec_word(fetch_window.sec[WIN_NEXT]);
      end else if (!sec_r[i_fetch_slot][WIN_PREV].valid) begin
        o_fetch_need = 1'b1;
        o_fetch_addr.word = sec_word(fetch_window.sec[WIN_PREV]);
      end
    end
    if (fetch_shift) begin
      if (!shift_have[WIN_CUR]) begin
        o_fetch_need = 1'b1;
        o_fetch_addr.word = sec_word(shift_window.sec[WIN_CUR]);
      end else if (!shift_have[WIN_NEXT]) begin
        o_fetch_need = 1'b1;
        o_fetch_addr.word = sec_word(shift_window.sec[WIN_NEXT]);
      end else if (!shift_have[WIN_PREV]) begin
        o_fetch_need = 1'b1;
        o_fetch_addr.word = sec_word(shift_window.sec[WIN_PREV]);
      end
    end
  end

  // REGISTER UPDATE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      for (int s = 0; s < int'(SLOTS); s++) begin
        count_r[s] <= '0;
        words_r[s] <= '0;
        sec_r[s] <= '0;
        shift_sec_r[s] <= '0;
        shift_base_r[s] <= '0;
      end
    end else begin
      // remainder of the load chip, one restoring step per cycle
      for (int s = 0; s < int'(SLOTS); s++) begin
        if (count_r[s] != '0) begin
          if (REM_W'(rem_r[s]) >= (REM_W'(i_chan_cfg[s].dump_chips) << (count_r[s] - COUNT_W'(1))))
          begin
            rem_r[s] <= CHIP_W'(REM_W'(rem_r[s])
                - (REM_W'(i_chan_cfg[s].dump_chips) << (count_r[s] - COUNT_W'(1))));
          end
          count_r[s] <= count_r[s] - COUNT_W'(1);
        end
      end

      // a new dump length restarts the remainder of a pending load
      for (int s = 0; s < int'(SLOTS); s++) begin
        if (valid_r[s] && update_r[s].load && (i_chan_cfg[s].dump_chips != length_r[s])) begin
          rem_r[s]   <= update_r[s].phase.chip;
          count_r[s] <= COUNT_W'(CHIP_W);
        end
      end

      // a set with new code fields restarts the prefetch of a pending load
      for (int s = 0; s < int'(SLOTS); s++) begin
        if (i_code_change[s] && valid_r[s] && update_r[s].load) begin
          words_r[s] <= '0;
          sec_r[s]   <= '0;
        end
      end

      // prefetch fills, matched on the word address
      if (i_fill_valid && valid_r[i_fill_slot] && fill_update.load
          && (i_fill_addr.slot == i_fill_slot)) begin
        for (int k = 0; k < int'(WINDOW); k++) begin
          if (!words_r[i_fill_slot][k].valid && (i_fill_addr.word == fill_window.word[k])) begin
            words_r[i_fill_slot][k] <= '{
                valid: 1'b1,
                pilot_ok: i_fill_pilot_ok,
                data_ok: i_fill_data_ok,
                word: i_fill_word
            };
          end
          if (!sec_r[i_fill_slot][k].valid && (i_fill_addr.word == sec_word(
                  fill_window.sec[k]
              ))) begin
            sec_r[i_fill_slot][k] <= '{
                valid: 1'b1,
                ok: sec_ok(i_fill_pilot_ok, i_fill_data_ok, fill_window.sec[k][5]),
                value: sec_value(i_fill_word, fill_window.sec[k][5:0])
            };
          end
        end
      end

      // shifted bits, matched on the word address
      if (i_fill_valid && fill_shift && (i_fill_addr.slot == i_fill_slot)) begin
        for (int k = 0; k < int'(WINDOW); k++) begin
          if (!shift_sec_r[i_fill_slot][k].valid && (i_fill_addr.word == sec_word(
                  fill_shift_window.sec[k]
              ))) begin
            shift_sec_r[i_fill_slot][k] <= '{
                valid: 1'b1,
                ok: sec_ok(i_fill_pilot_ok, i_fill_data_ok, fill_shift_window.sec[k][5]),
                value: sec_value(i_fill_word, fill_shift_window.sec[k][5:0])
            };
          end
        end
      end

      if (fetch_shift && !shift_current) begin
        shift_base_r[i_fetch_slot] <= i_fetch_sec_index;
        shift_sec_r[i_fetch_slot]  <= '0;
      end

      if (i_consume) begin
        valid_r[i_read_slot] <= 1'b0;
      end

      // a new update replaces the old one and restarts its prefetch
      if (i_upd_valid) begin
        valid_r[i_upd_slot]  <= 1'b1;
        update_r[i_upd_slot] <= i_upd;
        words_r[i_upd_slot]  <= '0;
        sec_r[i_upd_slot]    <= '0;
        shift_sec_r[i_upd_slot] <= '0;
        rem_r[i_upd_slot]    <= i_upd.phase.chip;
        count_r[i_upd_slot]  <= i_upd.load ? COUNT_W'(CHIP_W) : '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < int'(SLOTS); s++) begin
      length_r[s] <= i_chan_cfg[s].dump_chips;
    end
  end

  // APPLY TIME
  // The slot of the next cycle is compared with that cycle's time one cycle ahead, so the select
  // and the compare take a cycle of their own. An update that arrives in the cycle of the early read
  // is compared directly.
  logic   ahead_bypass;
  logic   ahead_valid;
  stime_t ahead_apply;
  logic   ahead_due_r;
  logic   ahead_late_r;
  logic   early_bypass;

  assign ahead_bypass = i_upd_valid && (i_upd_slot == i_ahead_slot);
  assign ahead_valid  = ahead_bypass || valid_r[i_ahead_slot];
  assign ahead_apply  = ahead_bypass ? i_upd.apply : update_r[i_ahead_slot].apply;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ahead_due_r  <= 1'b0;
      ahead_late_r <= 1'b0;
    end else begin
      ahead_due_r  <= ahead_valid && (ahead_apply <= i_ahead_time);
      ahead_late_r <= ahead_valid && (ahead_apply < i_ahead_time);
    end
  end

  assign early_bypass = i_upd_valid && (i_upd_slot == i_early_slot);
  assign o_early_due  = early_bypass ? (i_upd.apply <= i_time) : ahead_due_r;
  assign o_early_late = early_bypass ? (i_upd.apply < i_time) : ahead_late_r;

  // READ PORT
  logic read_words_ready;

  assign read_words_ready = (i_chan_cfg[i_read_slot].signal_type == SIG_L2C)
                         || ((&{words_r[i_read_slot][WIN_PREV].valid,
                                words_r[i_read_slot][WIN_CUR].valid,
                                words_r[i_read_slot][WIN_NEXT].valid})
                             && (&{sec_r[i_read_slot][WIN_PREV].valid,
                                   sec_r[i_read_slot][WIN_CUR].valid,
                                   sec_r[i_read_slot][WIN_NEXT].valid}));

  always_comb begin
    for (int s = 0; s < int'(SLOTS); s++) begin
      o_load_pending[s] = valid_r[s] && update_r[s].load;
    end
  end

  assign o_pending = valid_r[i_read_slot];
  assign o_update = update_r[i_read_slot];
  // A load is not ready in the cycle in which its dump length changes, before the restart.
  assign o_load_ready = (count_r[i_read_slot] == '0)
                     && (length_r[i_read_slot] == i_chan_cfg[i_read_slot].dump_chips)
                     && read_words_ready;
  assign o_load_dump_pos = rem_r[i_read_slot];
  assign o_load_words = words_r[i_read_slot];
  assign o_load_sec = sec_r[i_read_slot];

  always_comb begin
    for (int k = 0; k < int'(WINDOW); k++) begin
      o_shift_sec[k] = shift_sec_r[i_read_slot][k];
      o_shift_sec[k].valid = shift_sec_r[i_read_slot][k].valid
                          && (shift_base_r[i_read_slot] == i_read_sec_index);
    end
  end

  logic unused_bits;
  assign unused_bits = ^{fetch_update, fill_update, shift_window.word, fill_shift_window.word};

  // ASSERTIONS
`ifndef SYNTHESIS
  property p_fill_has_owner;
    @(posedge i_clk) disable iff (!i_rst_n) i_fill_valid |-> (i_fill_addr.slot == i_fill_slot);
  endproperty
  a_fill_has_owner :
  assert property (p_fill_has_owner);

  property p_load_remainder_below_length;
    @(posedge i_clk) disable iff (!i_rst_n)
      o_pending && o_update.load && o_load_ready && (i_chan_cfg[i_read_slot].dump_chips != '0)
      |-> (o_load_dump_pos < i_chan_cfg[i_read_slot].dump_chips);
  endproperty
  a_load_remainder_below_length :
  assert property (p_load_remainder_below_length);

  property p_consume_pending;
    @(posedge i_clk) disable iff (!i_rst_n) i_consume |-> valid_r[i_read_slot];
  endproperty
  a_consume_pending :
  assert property (p_consume_pending);
`endif

endmodule

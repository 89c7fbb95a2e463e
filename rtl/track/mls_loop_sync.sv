// Secondary-code sync of the loop engine: sign windows, the background match task and results.
module mls_loop_sync
  import mls_pkg::*;
  import mls_loop_pkg::*;
#(
    parameter int unsigned CHANNELS   = 32,
    parameter int unsigned CODE_WORDS = 32
) (
    input logic                       i_clk,
    input logic                       i_rst_n,
    input logic      [MISMATCH_W-1:0] i_mismatch_limit,
    input chan_cfg_t                  i_cfg,             // set of the dump

    // DUMP PROGRAM
    input  logic         i_first,
    input  logic         i_commit,
    input  logic         i_error,
    input  logic         i_good,
    input  chan_state_e  i_state,
    input  dump_t        i_dump,
    input  sync_word_t   i_word,
    output sync_word_t   o_word,
    output logic         o_ev_sync,
    output sync_result_t o_result,

    // CHANNEL RESETS
    input logic  i_cancel,
    input chan_t i_cancel_channel,

    // SECONDARY TABLE READS
    output logic       o_cr_valid [LANES],
    input  logic       i_cr_ready [LANES],
    output code_addr_t o_cr_addr  [LANES],
    input  logic       i_cr_rvalid[LANES],
    input  code_word_t i_cr_rdata [LANES],

    output logic o_busy
);

  localparam int unsigned LANE_CHANNELS = CHANNELS / LANES;
  localparam int unsigned INDEX_W = (CHANNELS > 1) ? $clog2(CHANNELS) : 1;
  localparam int unsigned WORD_BITS = 2 * CODE_WORD_CHIPS;
  localparam int unsigned SLICE_W = 2 * SIGNS - 1;
  localparam int unsigned LEN_W = SEC_W + 1;
  localparam int unsigned TABLE_WORD_W = 6;  // up to SEC_WORDS + 1 words, the last one virtual

  typedef struct packed {
    chan_t            channel;
    logic [SIGNS-1:0] window;
    logic [SEC_W-1:0] index;
    logic [SEC_W-1:0] length;   // SEC_LEN of the dump that queued the window
  } window_entry_t;

  // CHANNEL CONFIGURATION OF THE DUMP
  chan_cfg_t                    cfg;
  logic                         eligible;
  logic                         ends_epoch;
  logic                         sign;
  logic                         restart;
  logic      [SIGN_COUNT_W-1:0] kept_count;
  logic      [       SEC_W-1:0] index_next;
  logic                         push;

  // RESULT FLAGS
  logic      [    CHANNELS-1:0] live_r;  // window queued or in the task
  logic      [    CHANNELS-1:0] found_r;  // unique match waiting for its dump
  logic                         found_snap_r;
  logic                         live_snap_r;

  always_comb begin
    cfg = i_cfg;
    eligible   = (((cfg.signal_type == SIG_L1C) && (cfg.sec_len >= 11'(SIGNS)))
               || ((cfg.signal_type == SIG_E1) && (cfg.sec_len >= 11'(SEC_MIN_E1)))) && !i_word.sync;
    ends_epoch = (i_dump.phase.chip < cfg.dump_chips);
    sign = i_dump.acc[ARM_P][31];
    index_next = ((i_word.sign_index + 1'b1) == cfg.sec_len) ? '0 : i_word.sign_index + 1'b1;
    restart = (i_word.sign_count != '0) && (i_dump.phase.sec_index != index_next);
    kept_count = restart ? '0 : i_word.sign_count;
  end

  // SIGN RULES
  always_comb begin
    o_word    = i_word;
    o_ev_sync = 1'b0;
    push      = 1'b0;
    if (i_error) begin
      o_word = '0;
    end else if (eligible && ends_epoch) begin
      if (found_snap_r) begin
        o_word.sync       = 1'b1;
        o_word.sec_invert = o_result.invert;
        o_word.sec_shift  = o_result.shift;
        o_word.sign_count = '0;
        o_ev_sync         = 1'b1;
      end else if (i_good && (i_state == ST_TRACK)) begin
        o_word.sign_window = {sign, i_word.sign_window[SIGNS-1:1]};
        o_word.sign_count  = (kept_count == SIGN_COUNT_W'(SIGNS)) ? kept_count : kept_count + 1'b1;
        o_word.sign_index  = i_dump.phase.sec_index;
        push               = (o_word.sign_count == SIGN_COUNT_W'(SIGNS));
      end else begin
        o_word.sign_count = '0;
      end
    end
  end

  // WINDOW QUEUE
  // Each channel holds at most one queued window, so the queue never overflows.
  localparam int unsigned QUEUE_W = $bits(window_entry_t);

  logic          [INDEX_W-1:0] queue_head_r;
  logic          [INDEX_W-1:0] queue_tail_r;
  logic          [  INDEX_W:0] queue_count_r;
  logic                        queue_read;
  window_entry_t               queue_entry;
  window_entry_t               push_entry;

  assign push_entry = '{
          channel: i_dump.channel,
          window: o_word.sign_window,
          index: o_word.sign_index,
          length: cfg.sec_len
      };

  mls_ram_1r1w #(
      .WORDS(CHANNELS),
      .WIDTH(QUEUE_W)
  ) u_queue (
      .i_clk  (i_clk),
      .i_we   (i_rst_n && i_commit && push),
      .i_waddr(queue_tail_r),
      .i_wdata(push_entry),
      .i_re   (i_rst_n && queue_read),
      .i_raddr(queue_head_r),
      .o_rdata(queue_entry)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_head_r  <= '0;
      queue_tail_r  <= '0;
      queue_count_r <= '0;
    end else begin
      if (i_commit && push) begin
        queue_tail_r <= (32'(queue_tail_r) == CHANNELS - 1) ? '0 : queue_tail_r + 1'b1;
      end
      if (queue_read) begin
        queue_head_r <= (32'(queue_head_r) == CHANNELS - 1) ? '0 : queue_head_r + 1'b1;
      end
      queue_count_r <= queue_count_r + (INDEX_W + 1)'(i_commit && push) - (INDEX_W + 1)'(queue_read);
    end
  end

  // MATCH TASK
  typedef enum logic [2:0] {
    TASK_IDLE  = 3'd0,
    TASK_START = 3'd1,
    TASK_READ  = 3'd2,
    TASK_WAIT  = 3'd3,
    TASK_LOW   = 3'd4,
    TASK_HIGH  = 3'd5,
    TASK_DRAIN = 3'd6,
    TASK_END   = 3'd7
  } task_state_e;

  task_state_e                    task_r;
  chan_t                          channel_r;
  logic        [       SIGNS-1:0] window_r;
  logic        [       SEC_W-1:0] index_r;
  logic        [       LEN_W-1:0] length_r;
  logic        [TABLE_WORD_W-1:0] words_r;
  logic        [TABLE_WORD_W-1:0] word_r;
  logic        [   WORD_BITS-1:0] prev_r;
  logic        [   WORD_BITS-1:0] cur_r;
  logic        [   WORD_BITS-1:0] head_r;
  logic                           lane_r;
  logic        [      SLOT_W-1:0] slot_r;
  logic        [             1:0] drain_r;
  logic                           granted_r;
  logic                           word_in;
  code_word_t                     word_data;

  assign queue_read = (task_r == TASK_IDLE) && (queue_count_r != '0);
  assign word_in    = (task_r == TASK_WAIT) && i_cr_rvalid[lane_r];
  assign word_data  = i_cr_rdata[lane_r];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_read
    assign o_cr_valid[lane] = (task_r == TASK_READ) && (word_r != words_r) && (lane_r == 1'(lane))
                           && !granted_r;
    assign o_cr_addr[lane] = '{slot: slot_r, word: 9'(CODE_WORDS) + 9'(word_r)};
  end

  // BLOCK OF 32 OFFSETS
  // A block starts at offset 32 j and needs table bits 32 j .. 32 j + 62. Bits at or past the
  // table length wrap to the start of the table, which the first word keeps. A table shorter than
  // the window wraps twice, so its first word is kept as two copies of the table end to end.
  logic        [SLICE_W-1:0]                 raw_slice;
  logic        [SLICE_W-1:0]                 wrap_slice;
  logic        [SLICE_W-1:0]                 wrap_mask;
  logic        [SLICE_W-1:0]                 slice;
  logic        [    LEN_W:0]                 block_base;
  logic signed [  LEN_W+1:0]                 wrap_at;
  logic        [        5:0]                 wrap_shift;
  logic                                      match_step;
  logic        [  SIGNS-1:0][MISMATCH_W-1:0] mismatches;
  logic        [  SIGNS-1:0]                 offset_valid;

  always_comb begin
    match_step = (task_r == TASK_LOW) || (task_r == TASK_HIGH);
    block_base = (LEN_W + 1)'({word_r - TABLE_WORD_W'(2), (task_r == TASK_HIGH), 5'd0});
    raw_slice  = (task_r == TASK_HIGH) ? SLICE_W'({cur_r, prev_r} >> SIGNS) : SLICE_W'({cur_r, prev_r});
    wrap_at = $signed({2'b00, length_r}) - $signed({1'b0, block_base});
    if (wrap_at <= 0) begin
      wrap_shift = '0;
    end else if (wrap_at >= $signed((LEN_W + 2)'(SLICE_W))) begin
      wrap_shift = 6'(SLICE_W);
    end else begin
      wrap_shift = 6'(wrap_at);
    end
    for (int m = 0; m < int'(SLICE_W); m++) begin
      wrap_mask[m] = (wrap_at <= $signed((LEN_W + 2)'(m)));
    end
    wrap_slice = SLICE_W'(head_r << wrap_shift);
    slice      = (raw_slice & ~wrap_mask) | (wrap_slice & wrap_mask);
    for (int a = 0; a < int'(SIGNS); a++) begin
      mismatches[a]   = MISMATCH_W'($countones(window_r ^ slice[a+:SIGNS]));
      offset_valid[a] = ((LEN_W + 1)'(block_base) + (LEN_W + 1)'(a)) < (LEN_W + 1)'(length_r);
    end
  end

  // MATCH PIPELINE
  logic                                     match_valid_r;
  logic [          LEN_W:0]                 match_base_r;
  logic [        SIGNS-1:0][MISMATCH_W-1:0] match_count_r;
  logic [        SIGNS-1:0]                 match_offset_valid_r;
  logic [        SIGNS-1:0]                 normal;
  logic [        SIGNS-1:0]                 inverted;
  logic [        SIGNS-1:0]                 candidate;
  logic [        SIGNS-1:0]                 seen_before;
  logic                                     block_any;
  logic                                     block_two;
  logic [$clog2(SIGNS)-1:0]                 block_first;
  logic [              1:0]                 found_count_r;
  logic [        SEC_W-1:0]                 found_offset_r;
  logic                                     found_invert_r;
  logic [   MISMATCH_W-1:0]                 found_mismatches_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      match_valid_r <= 1'b0;
    end else begin
      match_valid_r <= match_step;
    end
  end

  always_ff @(posedge i_clk) begin
    if (match_step) begin
      match_base_r         <= block_base;
      match_count_r        <= mismatches;
      match_offset_valid_r <= offset_valid;
    end
  end

  always_comb begin
    for (int a = 0; a < int'(SIGNS); a++) begin
      normal[a] = match_offset_valid_r[a] && (match_count_r[a] <= i_mismatch_limit);
      inverted[a] = match_offset_valid_r[a]
                 && ((MISMATCH_W'(SIGNS) - match_count_r[a]) <= i_mismatch_limit);
    end
    candidate   = normal | inverted;
    seen_before = '0;
    block_two   = 1'b0;
    block_first = '0;
    for (int a = 1; a < int'(SIGNS); a++) begin
      seen_before[a] = seen_before[a-1] || candidate[a-1];
    end
    for (int a = SIGNS - 1; a >= 0; a--) begin
      if (candidate[a]) begin
        block_first = $clog2(SIGNS)'(a);
      end
      if ((normal[a] && inverted[a]) || (candidate[a] && seen_before[a])) begin
        block_two = 1'b1;
      end
    end
    block_any = (candidate != '0);
  end

  // TASK CONTROL
  logic                     task_end;
  logic                     unique_match;
  logic signed  [LEN_W+1:0] shift_raw;
  logic         [SEC_W-1:0] shift;
  sync_result_t             result_in;

  always_comb begin
    task_end = (task_r == TASK_END);
    unique_match = (found_count_r == 2'd1);
    shift_raw = $signed({2'b00, found_offset_r}) + (LEN_W + 2)'(SIGNS) - $signed({2'b00, index_r});
    if (shift_raw < 0) begin
      shift = SEC_W'(shift_raw + $signed({2'b00, length_r}));
    end else if (shift_raw >= $signed({1'b0, length_r, 1'b0})) begin
      shift = SEC_W'(shift_raw - $signed({1'b0, length_r, 1'b0}));
    end else if (shift_raw >= $signed({2'b00, length_r})) begin
      shift = SEC_W'(shift_raw - $signed({2'b00, length_r}));
    end else begin
      shift = SEC_W'(shift_raw);
    end
    result_in = '{
        invert: found_invert_r,
        shift: shift,
        offset: found_offset_r,
        mismatches: found_mismatches_r
    };
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      task_r        <= TASK_IDLE;
      granted_r     <= 1'b0;
      found_count_r <= '0;
      drain_r       <= '0;
    end else begin
      unique case (task_r)
        TASK_IDLE: begin
          if (queue_read) begin
            task_r <= TASK_START;
          end
        end
        TASK_START: begin
          found_count_r <= '0;
          granted_r     <= 1'b0;
          task_r        <= live_r[INDEX_W'(queue_entry.channel)] ? TASK_READ : TASK_IDLE;
        end
        TASK_READ: begin
          if (word_r == words_r) begin
            task_r <= TASK_LOW;
          end else if (i_cr_ready[lane_r] && !granted_r) begin
            granted_r <= 1'b1;
            task_r    <= TASK_WAIT;
          end
        end
        TASK_WAIT: begin
          if (word_in) begin
            granted_r <= 1'b0;
            task_r    <= (word_r == '0) ? TASK_READ : TASK_LOW;
          end
        end
        TASK_LOW: task_r <= TASK_HIGH;
        TASK_HIGH: begin
          task_r <= (word_r > words_r) ? TASK_DRAIN : TASK_READ;
        end
        TASK_DRAIN: begin
          drain_r <= drain_r + 1'b1;
          if (drain_r == 2'd1) begin
            drain_r <= '0;
            task_r  <= TASK_END;
          end
        end
        default:  task_r <= TASK_IDLE;
      endcase

      if (match_valid_r && block_any) begin
        if (block_two || (found_count_r != '0)) begin
          found_count_r <= 2'd2;
        end else begin
          found_count_r <= 2'd1;
        end
      end
    end
  end

  logic                 upper_lane;
  logic [WORD_BITS-1:0] short_table;
  logic [WORD_BITS-1:0] head_word;

  assign upper_lane = (32'(queue_entry.channel) >= LANE_CHANNELS);

  // SHORT TABLE
  always_comb begin
    short_table = word_data & ((WORD_BITS'(1) << length_r) - 1'b1);
    short_table = short_table | (short_table << length_r);
    head_word   = (length_r < LEN_W'(SIGNS)) ? short_table : word_data;
  end

  // A word advances the two-word buffer. The word after the last one is virtual and reads as zero.
  always_ff @(posedge i_clk) begin
    if (task_r == TASK_START) begin
      channel_r <= queue_entry.channel;
      window_r <= queue_entry.window;
      index_r <= queue_entry.index;
      length_r <= LEN_W'(queue_entry.length);
      words_r <= TABLE_WORD_W'((LEN_W'(queue_entry.length) + LEN_W'(63)) >> 6);
      word_r <= '0;
      lane_r <= upper_lane;
      slot_r    <= upper_lane ? SLOT_W'(32'(queue_entry.channel) - LANE_CHANNELS)
                              : SLOT_W'(queue_entry.channel);
      cur_r <= '0;
    end
    if (word_in) begin
      prev_r <= cur_r;
      cur_r  <= word_data;
      if (word_r == '0) begin
        head_r <= head_word;
      end
    end else if ((task_r == TASK_READ) && (word_r == words_r)) begin
      prev_r <= cur_r;
      cur_r  <= '0;
    end
    if (word_in || ((task_r == TASK_READ) && (word_r == words_r))) begin
      word_r <= word_r + 1'b1;
    end
    if (match_valid_r && block_any && (found_count_r == '0)) begin
      found_offset_r <= SEC_W'(match_base_r + (LEN_W + 1)'(block_first));
      found_invert_r <= !normal[block_first];
      found_mismatches_r <= normal[block_first] ? match_count_r[block_first]
                                                : MISMATCH_W'(SIGNS) - match_count_r[block_first];
    end
  end

  assign o_busy = (task_r != TASK_IDLE);

  // RESULTS
  logic write_result;

  assign write_result = task_end && live_r[INDEX_W'(channel_r)] && unique_match;

  mls_ram_1r1w #(
      .WORDS(CHANNELS),
      .WIDTH($bits(sync_result_t))
  ) u_results (
      .i_clk  (i_clk),
      .i_we   (i_rst_n && write_result),
      .i_waddr(INDEX_W'(channel_r)),
      .i_wdata(result_in),
      .i_re   (i_rst_n && i_first),
      .i_raddr(INDEX_W'(i_dump.channel)),
      .o_rdata(o_result)
  );

  // The flags are sampled together with the result read, so a match that ends during a dump's
  // program is seen by the channel's next dump.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r       <= '0;
      found_r      <= '0;
      found_snap_r <= 1'b0;
      live_snap_r  <= 1'b0;
    end else begin
      if (i_first) begin
        found_snap_r <= found_r[INDEX_W'(i_dump.channel)];
        live_snap_r  <= live_r[INDEX_W'(i_dump.channel)];
      end
      if (task_end) begin
        live_r[INDEX_W'(channel_r)] <= 1'b0;
        if (live_r[INDEX_W'(channel_r)]) begin
          found_r[INDEX_W'(channel_r)] <= unique_match;
        end
      end
      if (i_commit && (i_error || (eligible && ends_epoch))) begin
        found_r[INDEX_W'(i_dump.channel)] <= 1'b0;
      end
      if (i_commit && push) begin
        live_r[INDEX_W'(i_dump.channel)] <= 1'b1;
      end
      if (i_commit && i_error) begin
        live_r[INDEX_W'(i_dump.channel)] <= 1'b0;
      end
      if (i_cancel) begin
        live_r[INDEX_W'(i_cancel_channel)]  <= 1'b0;
        found_r[INDEX_W'(i_cancel_channel)] <= 1'b0;
      end
    end
  end

  logic unused;
  assign unused = ^{cfg, i_dump, i_cancel_channel, channel_r};

`ifndef SYNTHESIS
  property p_one_window;
    @(posedge i_clk) disable iff (!i_rst_n) (i_commit && push) |-> !live_r[INDEX_W'(i_dump.channel)];
  endproperty
  a_one_window :
  assert property (p_one_window);

  property p_queue_room;
    @(posedge i_clk) disable iff (!i_rst_n)
      (i_commit && push) |-> (32'(queue_count_r) < CHANNELS) || queue_read;
  endproperty
  a_queue_room :
  assert property (p_queue_room);

  // A window must be decided before the channel's next epoch ends.
  property p_match_in_time;
    @(posedge i_clk) disable iff (!i_rst_n)
      (i_commit && eligible && ends_epoch && !i_error) |-> !live_snap_r;
  endproperty
  a_match_in_time :
  assert property (p_match_in_time);

  property p_read_handshake;
    @(posedge i_clk) disable iff (!i_rst_n)
      (o_cr_valid[0] && i_cr_ready[0]) || (o_cr_valid[1] && i_cr_ready[1]) |=> (task_r == TASK_WAIT);
  endproperty
  a_read_handshake :
  assert property (p_read_handshake);

  property p_read_answered;
    @(posedge i_clk) disable iff (!i_rst_n)
      (task_r == TASK_WAIT) && granted_r |-> i_cr_rvalid[lane_r];
  endproperty
  a_read_answered :
  assert property (p_read_answered);

  property p_sync_needs_table;
    @(posedge i_clk) disable iff (!i_rst_n) (task_r == TASK_READ) |-> (length_r >= LEN_W'(SEC_MIN_E1));
  endproperty
  a_sync_needs_table :
  assert property (p_sync_needs_table);
`endif

endmodule

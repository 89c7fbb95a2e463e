// Replica code source of up to four samples a cycle, with code NCO, word prefetch and LFSR.
module mls_replica_code
  import mls_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_abort,
    input logic i_start,
    input acq_signal_e i_signal,
    input logic [31:0] i_code_rate,
    input logic [31:0] i_dwell,
    input logic [CHIP_W-1:0] i_code_len,
    input logic [31:0] i_lfsr_taps,
    input logic [31:0] i_lfsr_init,
    input logic [19:0] i_lfsr_len,
    input logic [31:0] i_lfsr_start,  // state at the first chip
    input logic [19:0] i_lfsr_left,  // steps from the start to the short-cycle reload
    input logic i_segment,  // CL segment over the first half of the dwell
    input logic [32:0] i_tmboc_mask,
    input logic i_lane,
    input logic [SLOT_W-1:0] i_slot,
    input logic i_credit,
    output logic o_fire,
    output logic o_cr_valid,
    input logic i_cr_ready,
    output logic o_cr_lane,
    output code_addr_t o_cr_addr,
    input logic i_cr_rvalid,
    input code_word_t i_cr_rdata,
    output logic o_valid,
    output logic [2:0] o_count,
    output logic [3:0] o_nonzero,
    output logic [3:0] o_negative,
    output logic o_last
);

  localparam int unsigned GROUP = 4;
  localparam int unsigned RATE_W = 34;  // four code steps with carry
  localparam int unsigned WORD_DEPTH = 2;
  localparam int unsigned WORD_INDEX_W = 9;
  localparam int unsigned CHIP_LEFT_W = CHIP_W + 1;  // up to twice the code length
  localparam logic [5:0] MOD33_LAST = 6'd32;

  logic pilot;
  logic e1c;
  logic composite_even;  // the relevant composite chips are the even ones (CM)

  assign e1c            = i_signal == ACQ_E1C;
  assign pilot          = (i_signal == ACQ_PILOT) || e1c;
  assign composite_even = i_signal == ACQ_CM;

  // JOB CONSTANTS
  logic [      RATE_W-1:0] rate_three_r;
  logic [WORD_INDEX_W-1:0] last_word_r;
  logic [             5:0] last_word_chips_r;
  logic [ CHIP_LEFT_W-1:0] chip_period_r;
  logic [      CHIP_W-1:0] code_len_less;

  assign code_len_less = i_code_len - 1'b1;

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      rate_three_r      <= RATE_W'(i_code_rate) + {1'b0, i_code_rate, 1'b0};
      last_word_r       <= WORD_INDEX_W'(code_len_less[CHIP_W-1:5]);
      last_word_chips_r <= {1'b0, code_len_less[4:0]} + 6'd1;
      chip_period_r     <= pilot ? CHIP_LEFT_W'(i_code_len) : {i_code_len, 1'b0};
    end
  end

  // CODE WORD FETCH
  logic                    fetch_r;
  logic                    lane_r;
  logic [             1:0] inflight_r;
  logic [             1:0] inflight_nxt;
  logic [             1:0] drop_r;
  logic [WORD_INDEX_W-1:0] request_word_r;
  logic [WORD_INDEX_W-1:0] receive_word_r;
  logic                    request_taken;
  logic                    response_kept;
  logic                    flush;

  // WORD FIFO
  logic [            31:0] word_r         [WORD_DEPTH];
  logic                    word_last_r    [WORD_DEPTH];
  logic [             1:0] word_count_r;
  logic                    word_read_r;
  logic                    word_write_r;
  logic                    word_pop;
  logic [            31:0] head_word;
  logic                    head_last;
  logic                    head_valid;

  assign head_word = word_r[word_read_r];
  assign head_last = word_last_r[word_read_r];
  assign head_valid = word_count_r != '0;

  assign o_cr_valid    = fetch_r && (lane_r == i_lane) &&
                         ((3'(word_count_r) + 3'(inflight_r)) < 3'(WORD_DEPTH));
  assign o_cr_lane = lane_r;
  assign o_cr_addr = '{slot: i_slot, word: request_word_r};
  assign request_taken = o_cr_valid && i_cr_ready;
  assign inflight_nxt = inflight_r + 2'(request_taken) - 2'(i_cr_rvalid);
  assign response_kept = i_cr_rvalid && (drop_r == '0) && !flush;

  // Outstanding requests survive an abort and the end of a dwell. Their
  // responses are counted out and dropped, and the lane select holds until
  // they are back, because the response is picked by the current lane.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inflight_r <= '0;
      drop_r     <= '0;
      lane_r     <= 1'b0;
    end else begin
      inflight_r <= inflight_nxt;
      if (flush) begin
        drop_r <= inflight_nxt;
      end else if (i_cr_rvalid && (drop_r != '0)) begin
        drop_r <= drop_r - 1'b1;
      end
      if (inflight_r == '0) begin
        lane_r <= i_lane;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) begin
      word_count_r <= '0;
      word_read_r  <= 1'b0;
      word_write_r <= 1'b0;
    end else begin
      word_count_r <= word_count_r + 2'(response_kept) - 2'(word_pop);
      if (response_kept) begin
        word_write_r <= !word_write_r;
      end
      if (word_pop) begin
        word_read_r <= !word_read_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (response_kept) begin
      word_r[word_write_r]      <= i_cr_rdata.pilot;
      word_last_r[word_write_r] <= receive_word_r == last_word_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      request_word_r <= '0;
      receive_word_r <= '0;
    end else begin
      if (request_taken) begin
        request_word_r <= (request_word_r == last_word_r) ? '0 : request_word_r + 1'b1;
      end
      if (response_kept) begin
        receive_word_r <= (receive_word_r == last_word_r) ? '0 : receive_word_r + 1'b1;
      end
    end
  end

  // GENERATOR STATE
  logic                   running_r;
  logic [           31:0] remaining_r;
  logic [           31:0] frac_r;
  logic [CHIP_LEFT_W-1:0] chip_left_r;
  logic [            5:0] mod33_r;
  logic                   odd_r;  // composite chip parity
  logic [           31:0] lfsr_r;
  logic [           19:0] lfsr_left_r;
  logic [           31:0] bits_r;  // pilot chips of the current word, base chip in bit 0
  logic [            5:0] bits_left_r;

  // GROUP SPAN
  logic [     RATE_W-1:0] sum                                                            [2*GROUP];
  logic [            2:0] span;
  logic [            2:0] count;
  logic                   last;
  logic                   fire;
  logic                   chips_ready;
  logic                   advance;
  logic [           31:0] frac_nxt;

  assign sum[0] = RATE_W'(frac_r);
  assign sum[1] = RATE_W'(frac_r) + RATE_W'(i_code_rate);
  assign sum[2] = RATE_W'(frac_r) + {1'b0, i_code_rate, 1'b0};
  assign sum[3] = RATE_W'(frac_r) + rate_three_r;
  assign sum[4] = RATE_W'(frac_r) + {i_code_rate, 2'b00};

  // Counts above GROUP never occur. The spare entries keep every index in range.
  for (genvar k = GROUP + 1; k < 2 * GROUP; k++) begin : g_spare
    assign sum[k] = '0;
  end

  // A group ends before the sample whose chip is two past the base, so the
  // base moves by at most one chip and every sample sees the base or the next.
  always_comb begin
    span = 3'd1;
    if (!sum[4][RATE_W-1]) begin
      span = 3'd4;
    end else if (!sum[3][RATE_W-1]) begin
      span = 3'd3;
    end else if (!sum[2][RATE_W-1]) begin
      span = 3'd2;
    end
  end

  assign count       = ((remaining_r < 32'(GROUP)) && (remaining_r[2:0] < span)) ?
      remaining_r[2:0] : span;
  assign last = remaining_r == 32'(count);
  assign chips_ready = !pilot || (bits_left_r > 6'd1) || ((bits_left_r == 6'd1) && head_valid);
  assign fire = running_r && i_credit && chips_ready;
  assign advance = fire && sum[count][32];
  assign frac_nxt = sum[count][31:0];
  assign flush = i_abort || (fire && last);

  // CHIP WINDOW
  logic        wrap;
  logic [ 5:0] mod33_next;
  logic        pilot_bit_next;
  logic        relevant_base;
  logic [31:0] lfsr_step;
  logic        lfsr_reload;
  logic        load_word;
  logic        lfsr_pilot_neg;
  logic        lfsr_data_neg;
  logic        lfsr_chip;

  assign wrap           = chip_left_r == CHIP_LEFT_W'(1);
  assign mod33_next     = (wrap || (mod33_r == MOD33_LAST)) ? 6'd0 : mod33_r + 1'b1;
  assign pilot_bit_next = (bits_left_r > 6'd1) ? bits_r[1] : head_word[0];
  assign relevant_base  = composite_even ? !odd_r : odd_r;
  assign lfsr_reload    = (i_lfsr_len != '0) && (lfsr_left_r == 20'd1);
  assign load_word      = (bits_left_r == '0) && head_valid;
  assign word_pop       = load_word || (advance && pilot && (bits_left_r == 6'd1));

  logic unused_lfsr_pilot_double;
  logic unused_lfsr_data_double;

  mls_code_gen u_lfsr (
      .i_frac        ('0),
      .i_chip_mod33  ('0),
      .i_tmboc_mask  ('0),
      .i_e1          (1'b0),
      .i_pilot_bit   (1'b0),
      .i_data_bit    (1'b0),
      .o_pilot_neg   (lfsr_pilot_neg),
      .o_data_neg    (lfsr_data_neg),
      .o_pilot_double(unused_lfsr_pilot_double),
      .o_data_double (unused_lfsr_data_double),
      .i_lfsr_state  (lfsr_r),
      .i_lfsr_taps   (i_lfsr_taps),
      .o_lfsr_next   (lfsr_step),
      .o_lfsr_chip   (lfsr_chip)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      running_r   <= 1'b0;
      fetch_r     <= 1'b0;
      bits_left_r <= '0;
    end else if (i_start) begin
      running_r   <= i_dwell != '0;
      fetch_r     <= pilot && (i_dwell != '0);
      bits_left_r <= '0;
    end else begin
      if (fire && last) begin
        running_r   <= 1'b0;
        fetch_r     <= 1'b0;
        bits_left_r <= '0;
      end else if (load_word) begin
        bits_left_r <= head_last ? last_word_chips_r : 6'd32;
      end else if (advance && pilot) begin
        if (bits_left_r == 6'd1) begin
          bits_left_r <= head_last ? last_word_chips_r : 6'd32;
        end else begin
          bits_left_r <= bits_left_r - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      remaining_r <= i_dwell;
      frac_r      <= '0;
      chip_left_r <= pilot ? CHIP_LEFT_W'(i_code_len) : {i_code_len, 1'b0};
      mod33_r     <= '0;
      odd_r       <= 1'b0;
      lfsr_r      <= i_lfsr_start;
      lfsr_left_r <= i_lfsr_left;
    end else if (fire) begin
      remaining_r <= remaining_r - 32'(count);
      frac_r      <= frac_nxt;
      if (advance) begin
        chip_left_r <= wrap ? chip_period_r : chip_left_r - 1'b1;
        mod33_r     <= mod33_next;
        odd_r       <= !wrap && !odd_r;
        // CM restarts with the composite period, where the reload meets its
        // short cycle. A CL segment runs on through the wrap.
        if (wrap && !i_segment) begin
          lfsr_r      <= i_lfsr_init;
          lfsr_left_r <= i_lfsr_len;
        end else if (relevant_base && lfsr_reload) begin
          lfsr_r      <= i_lfsr_init;
          lfsr_left_r <= i_lfsr_len;
        end else if (relevant_base) begin
          lfsr_r      <= lfsr_step;
          lfsr_left_r <= lfsr_left_r - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_word) begin
      bits_r <= head_word;
    end else if (advance && pilot) begin
      bits_r <= (bits_left_r == 6'd1) ? head_word : {1'b0, bits_r[31:1]};
    end
  end

  // SECOND HALF OF A CL SEGMENT
  logic [31:0] sample_index_r;
  logic [31:0] half_dwell_r;

  // E1C PERIOD END
  // An E1C replica carries one code period from sample 0 and is zero after
  // the first wrap of the chip count.
  logic        period_done_r;

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      period_done_r <= 1'b0;
    end else if (advance && wrap) begin
      period_done_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      sample_index_r <= '0;
      half_dwell_r   <= i_dwell >> 1;
    end else if (fire) begin
      sample_index_r <= sample_index_r + 32'(count);
    end
  end

  // GROUP STAGE
  logic             group_valid_r;
  logic [      2:0] group_count_r;
  logic             group_last_r;
  logic [GROUP-1:0] group_next_r;  // sample sits on the chip after the base
  logic [     31:0] group_frac_r                                                [GROUP];
  logic [      1:0] group_bit_r;
  logic [      5:0] group_mod33_r                                               [    2];
  logic [      1:0] group_nonzero_r;
  logic [      1:0] group_negative_r;
  logic [GROUP-1:0] group_blank_r;
  logic [GROUP-1:0] group_period_r;  // sample lies in the first E1C code period

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      group_valid_r <= 1'b0;
    end else begin
      group_valid_r <= fire;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fire) begin
      group_count_r    <= count;
      group_last_r     <= last;
      group_bit_r      <= {pilot_bit_next, bits_r[0]};
      group_mod33_r[0] <= mod33_r;
      group_mod33_r[1] <= mod33_next;
      group_nonzero_r  <= {!relevant_base, relevant_base};
      group_negative_r <= {!relevant_base && lfsr_r[0], relevant_base && lfsr_r[0]};
      for (int k = 0; k < GROUP; k++) begin
        group_next_r[k]   <= sum[k][32];
        group_frac_r[k]   <= sum[k][31:0];
        group_blank_r[k]  <= i_segment && (sample_index_r + 32'(k) >= half_dwell_r);
        group_period_r[k] <= !period_done_r && !(sum[k][32] && wrap);
      end
    end
  end

  // SIGN STAGE
  logic [GROUP-1:0] pilot_neg;
  logic [GROUP-1:0] unused_sign;

  logic [GROUP-1:0] unused_sign_pilot_double;
  logic [GROUP-1:0] unused_sign_data_double;

  for (genvar k = 0; k < GROUP; k++) begin : g_sign
    logic [31:0] lfsr_unused;
    logic        chip_unused;

    mls_code_gen u_sign (
        .i_frac        (group_frac_r[k]),
        .i_chip_mod33  (group_mod33_r[group_next_r[k]]),
        .i_tmboc_mask  (i_tmboc_mask),
        .i_e1          (1'b0),
        .i_pilot_bit   (group_bit_r[group_next_r[k]]),
        .i_data_bit    (1'b0),
        .o_pilot_neg   (pilot_neg[k]),
        .o_data_neg    (unused_sign[k]),
        .o_pilot_double(unused_sign_pilot_double[k]),
        .o_data_double (unused_sign_data_double[k]),
        .i_lfsr_state  ('0),
        .i_lfsr_taps   ('0),
        .o_lfsr_next   (lfsr_unused),
        .o_lfsr_chip   (chip_unused)
    );

    logic unused_lfsr;
    assign unused_lfsr = ^{lfsr_unused, chip_unused};
  end

  logic             out_valid_r;
  logic [      2:0] out_count_r;
  logic             out_last_r;
  logic [GROUP-1:0] out_nonzero_r;
  logic [GROUP-1:0] out_negative_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      out_valid_r <= 1'b0;
    end else begin
      out_valid_r <= group_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (group_valid_r) begin
      out_count_r <= group_count_r;
      out_last_r  <= group_last_r;
      for (int k = 0; k < GROUP; k++) begin
        if (e1c) begin
          out_nonzero_r[k]  <= group_period_r[k];
          out_negative_r[k] <= group_period_r[k] && pilot_neg[k];
        end else if (pilot) begin
          out_nonzero_r[k]  <= 1'b1;
          out_negative_r[k] <= pilot_neg[k];
        end else begin
          out_nonzero_r[k]  <= group_nonzero_r[group_next_r[k]] && !group_blank_r[k];
          out_negative_r[k] <= group_negative_r[group_next_r[k]] && !group_blank_r[k];
        end
      end
    end
  end

  assign o_fire     = fire;
  assign o_valid    = out_valid_r;
  assign o_count    = out_count_r;
  assign o_last     = out_last_r;
  assign o_nonzero  = out_nonzero_r;
  assign o_negative = out_negative_r;

  // The data half of the code word and the sign outputs of the LFSR instance are not used.
  logic unused_gen;
  assign unused_gen = ^{unused_sign, i_cr_rdata.data, lfsr_pilot_neg, lfsr_data_neg, lfsr_chip};

`ifndef SYNTHESIS
  a_word_fifo_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    response_kept |-> (word_count_r < 2'(WORD_DEPTH)) || word_pop);
  a_word_fifo_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) word_pop |-> head_valid);
  a_response_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cr_rvalid |-> (inflight_r != '0));
  a_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_cr_valid && !i_cr_ready && !flush) |=> (o_cr_valid && $stable(
      o_cr_addr
  )));
  a_lane_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (inflight_r != '0) |=> $stable(
      o_cr_lane
  ) || (inflight_r == '0));
  a_group_span :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fire |-> (count != '0) && (count <= 3'(GROUP)));
  a_pilot_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (fire && pilot) |-> (bits_left_r != '0));
`endif

endmodule

// AXI4 read engine for host code loads and lane reloads into the code memories.
module mls_dma_axi_rd
  import mls_pkg::*;
  import mls_axi_pkg::*;
  import mls_host_pkg::*;
#(
    parameter int unsigned CHANNELS   = 32,
    parameter int unsigned CODE_CHIPS = 10230
) (
    input logic   i_clk,
    input logic   i_rst_n,
    input stime_t i_time,

    // HOST LOAD COMMAND
    input  logic               i_load_start,
    input  logic  [ADDR_W-1:0] i_load_addr,
    input  logic  [       8:0] i_load_words,
    input  chan_t              i_load_channel,
    input  logic               i_load_inject,
    input  logic  [       8:0] i_load_inject_word,
    output logic               o_load_pending,       // accepted and not yet finished
    output logic               o_load_result_valid,
    output logic  [       1:0] o_load_result,        // 1 done, 2 AXI error, 3 refused

    // CHANNELS
    input  chan_state_e                i_chan_state[CHANNELS],
    input  logic        [CHANNELS-1:0] i_code_busy,
    output logic        [CHANNELS-1:0] o_load_busy,

    // CODE MEMORY WRITES
    output logic       o_cw_valid  [LANES],
    input  logic       i_cw_ready  [LANES],
    output code_addr_t o_cw_addr   [LANES],
    output code_word_t o_cw_data   [LANES],
    output logic       o_cw_corrupt[LANES],

    // RELOADS
    input  logic [ SLOTS-1:0] i_reload_req [LANES],
    output logic              o_reload_done[LANES],
    output logic [SLOT_W-1:0] o_reload_slot[LANES],
    output logic              o_reload_ok  [LANES],

    // EVENTS AND FLAGS
    output logic   o_ev_valid,
    input  logic   i_ev_ready,
    output event_t o_ev,
    output logic   o_flag_done,
    output logic   o_flag_failed,
    output logic   o_flag_reload_failed,
    output logic   o_err_read,
    output logic   o_err_refused,

    // AXI4 READ CHANNELS
    output logic              o_m_arvalid,
    input  logic              i_m_arready,
    output logic [  ID_W-1:0] o_m_arid,
    output logic [ADDR_W-1:0] o_m_araddr,
    output logic [       7:0] o_m_arlen,
    output logic [       2:0] o_m_arsize,
    output logic [       1:0] o_m_arburst,
    output logic [       3:0] o_m_arcache,
    output logic [       2:0] o_m_arprot,
    input  logic              i_m_rvalid,
    output logic              o_m_rready,
    input  logic [  ID_W-1:0] i_m_rid,
    input  logic [DATA_W-1:0] i_m_rdata,
    input  logic [       1:0] i_m_rresp,
    input  logic              i_m_rlast
);

  localparam int unsigned LANE_CHANNELS = CHANNELS / LANES;
  localparam int unsigned CODE_WORDS = (CODE_CHIPS + CODE_WORD_CHIPS - 1) / CODE_WORD_CHIPS;
  localparam int unsigned INDEX_W = $clog2(CHANNELS);
  localparam int unsigned CHANNEL_SLOTS = 1 << INDEX_W;
  localparam int unsigned WORD_INDEX_W = 9;
  localparam int unsigned BEAT_W = 10;
  localparam int unsigned READ_W = $clog2(MAX_READS + 1);
  localparam logic [3:0] CACHE_NORMAL = 4'b0011;
  localparam logic [ID_W-1:0] READ_ID = ID_W'(4);
  localparam int unsigned SETTLE_CYCLES = 2;
  localparam int unsigned REPORT_CYCLES = 2 * FRAME_CYCLES;  // last R beat to reload done
  localparam int unsigned REPORT_W = $clog2(REPORT_CYCLES);

  // REFUSAL AND FAILURE REASONS IN ARGUMENT 0
  localparam logic [31:0] WHY_NOT_IDLE = 32'd1;
  localparam logic [31:0] WHY_CODE_BUSY = 32'd2;
  localparam logic [31:0] WHY_BAD_COMMAND = 32'd3;
  localparam logic [31:0] WHY_AXI_ERROR = 32'd1;
  localparam logic [31:0] WHY_NEVER_LOADED = 32'd2;

  // ADDRESS TABLE
  logic [ADDR_W-1:0] table_addr_r[CHANNELS];
  logic [WORD_INDEX_W-1:0] table_words_r[CHANNELS];
  logic [CHANNELS-1:0] table_valid_r;

  // READ VIEWS
  chan_state_e state_view[CHANNEL_SLOTS];
  logic [CHANNEL_SLOTS-1:0] code_busy_view;
  logic [CHANNEL_SLOTS-1:0] table_valid_view;
  logic [ADDR_W-1:0] table_addr_view[CHANNEL_SLOTS];
  logic [WORD_INDEX_W-1:0] table_words_view[CHANNEL_SLOTS];

  // HOST COMMAND
  logic host_pending_r;
  logic [ADDR_W-1:0] host_addr_r;
  logic [WORD_INDEX_W-1:0] host_words_r;
  chan_t host_channel_r;
  logic host_inject_r;
  logic [WORD_INDEX_W-1:0] host_inject_word_r;

  logic bad_command;
  logic host_idle;
  logic refuse;

  // RELOAD REQUESTS
  logic [CHANNELS-1:0] reload_want;
  logic reload_any;
  logic [INDEX_W-1:0] reload_pick;

  // LOAD IN PROGRESS
  load_state_e state_r;
  logic is_reload_r;
  logic [INDEX_W-1:0] channel_r;
  logic lane_r;
  logic [SLOT_W-1:0] slot_r;
  logic [ADDR_W-1:0] ar_addr_r;
  logic [BEAT_W-1:0] ar_left_r;  // beats still to request
  logic [BEAT_W-1:0] r_left_r;  // beats still to receive
  logic [WORD_INDEX_W-1:0] r_word_r;  // code memory word of the next beat
  logic [WORD_INDEX_W-1:0] r_primary_left_r;
  logic inject_r;
  logic [WORD_INDEX_W-1:0] inject_word_r;
  logic failed_r;
  logic [1:0] result_r;
  logic [31:0] why_r;
  logic [$clog2(SETTLE_CYCLES+1)-1:0] settle_r;

  // RELOAD REPORT DELAY
  logic report_wait_r;
  logic [REPORT_W-1:0] report_count_r;
  logic last_beat;
  logic drained;
  logic report_due;
  logic reload_report;

  // READ ADDRESS
  logic ar_valid_r;
  logic [7:0] ar_len_r;
  logic [READ_W-1:0] reads_r;
  logic [BEAT_W-1:0] burst_beats;
  logic [BEAT_W-1:0] page_beats;
  logic ar_take;
  logic ar_done;
  logic r_take;
  logic rlast_take;

  // CODE WORD BUFFER
  cw_entry_t cw_buf_r[2];
  logic cw_head_r;
  logic [1:0] cw_count_r;
  logic [1:0] cw_count_nxt;
  logic cw_push;
  logic cw_pop;
  logic r_ready_r;
  cw_entry_t cw_head;

  // EVENT
  logic ev_valid_r;
  event_t ev_r;

  // CHANNEL ADDRESSING
  function automatic logic channel_lane(logic [INDEX_W-1:0] channel);
    return (32'(channel) >= LANE_CHANNELS);
  endfunction

  function automatic logic [SLOT_W-1:0] channel_slot(logic [INDEX_W-1:0] channel);
    return channel_lane(channel) ? SLOT_W'(32'(channel) - LANE_CHANNELS) : SLOT_W'(channel);
  endfunction

  // CHANNEL READ VIEWS
  // A channel index has spare values when CHANNELS is not a power of two. The spare entries read
  // as idle, free and never loaded, so every read by channel index stays inside its array.
  for (genvar c = 0; c < CHANNEL_SLOTS; c++) begin : g_view
    if (c < CHANNELS) begin : g_channel
      assign state_view[c]       = i_chan_state[c];
      assign code_busy_view[c]   = i_code_busy[c];
      assign table_valid_view[c] = table_valid_r[c];
      assign table_addr_view[c]  = table_addr_r[c];
      assign table_words_view[c] = table_words_r[c];
    end else begin : g_spare
      assign state_view[c]       = ST_IDLE;
      assign code_busy_view[c]   = 1'b0;
      assign table_valid_view[c] = 1'b0;
      assign table_addr_view[c]  = '0;
      assign table_words_view[c] = '0;
    end
  end

  // HOST COMMAND
  assign o_load_pending = host_pending_r || (state_r != LD_IDLE && !is_reload_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      host_pending_r <= 1'b0;
    end else if (i_load_start) begin
      host_pending_r <= 1'b1;
    end else if (state_r == LD_IDLE) begin
      host_pending_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_load_start) begin
      host_addr_r        <= {i_load_addr[ADDR_W-1:3], 3'd0};
      host_words_r       <= i_load_words;
      host_channel_r     <= i_load_channel;
      host_inject_r      <= i_load_inject;
      host_inject_word_r <= i_load_inject_word;
    end
  end

  // REFUSAL
  assign bad_command = (32'(host_channel_r) >= CHANNELS) || (host_words_r == '0) ||
                       (32'(host_words_r) > CODE_WORDS);
  assign host_idle = (state_view[INDEX_W'(host_channel_r)] == ST_IDLE);
  assign refuse = bad_command || !host_idle || code_busy_view[INDEX_W'(host_channel_r)];

  // RELOAD SELECTION
  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      reload_want[c] = i_reload_req[c/LANE_CHANNELS][c%LANE_CHANNELS];
    end
    reload_any  = (reload_want != '0);
    reload_pick = '0;
    for (int c = CHANNELS - 1; c >= 0; c--) begin
      if (reload_want[c]) begin
        reload_pick = INDEX_W'(c);
      end
    end
  end

  // BURST SIZE
  // A burst stops at 16 beats, at the end of the load and at the next 4 KB page.
  assign page_beats = BEAT_W'(10'd512 - 10'(ar_addr_r[11:3]));
  always_comb begin
    burst_beats = BEAT_W'(MAX_BURST);
    if (ar_left_r < burst_beats) begin
      burst_beats = ar_left_r;
    end
    if (page_beats < burst_beats) begin
      burst_beats = page_beats;
    end
  end

  assign ar_take    = (state_r == LD_RUN) && !ar_valid_r && !failed_r && (ar_left_r != '0) &&
                      (reads_r < READ_W'(MAX_READS));
  assign ar_done = ar_valid_r && i_m_arready;
  assign r_take = i_m_rvalid && o_m_rready;
  assign rlast_take = r_take && i_m_rlast;

  // REPORT POINT
  // A successful reload answers a fixed time after its last beat, so its sample follows from the
  // read trace alone. The lane's write hold takes the last word within the delay, and the
  // answer waits for the buffer only if that bound is ever broken, which an assertion reports.
  assign last_beat = (state_r == LD_RUN) && r_take && (r_left_r == BEAT_W'(1));
  assign drained = (r_left_r == '0) && (reads_r == '0) && !ar_valid_r && (cw_count_r == '0);
  assign report_due = report_wait_r && (report_count_r == '0);
  assign reload_report = (state_r == LD_RUN) && is_reload_r && !failed_r && report_due && drained;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      report_wait_r  <= 1'b0;
      report_count_r <= '0;
    end else if (state_r != LD_RUN) begin
      report_wait_r <= 1'b0;
    end else if (last_beat) begin
      report_wait_r  <= 1'b1;
      report_count_r <= REPORT_W'(REPORT_CYCLES - 1);
    end else if (report_wait_r && (report_count_r != '0)) begin
      report_count_r <= report_count_r - 1'b1;
    end
  end

  // LOAD SEQUENCE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r       <= LD_IDLE;
      is_reload_r   <= 1'b0;
      ar_valid_r    <= 1'b0;
      reads_r       <= '0;
      failed_r      <= 1'b0;
      result_r      <= '0;
      ev_valid_r    <= 1'b0;
      settle_r      <= '0;
      table_valid_r <= '0;
    end else begin
      reads_r <= reads_r + READ_W'(ar_take) - READ_W'(rlast_take);
      if (ar_take) begin
        ar_valid_r <= 1'b1;
      end else if (ar_done) begin
        ar_valid_r <= 1'b0;
      end
      if (ev_valid_r && i_ev_ready) begin
        ev_valid_r <= 1'b0;
      end

      unique case (state_r)
        LD_IDLE: begin
          failed_r <= 1'b0;
          if (host_pending_r) begin
            state_r     <= LD_CHECK;
            is_reload_r <= 1'b0;
          end else if (reload_any) begin
            is_reload_r <= 1'b1;
            if (table_valid_view[reload_pick]) begin
              state_r <= LD_RUN;
            end else begin
              state_r  <= LD_EVENT;
              failed_r <= 1'b1;
            end
          end
        end
        LD_CHECK: begin
          if (refuse) begin
            state_r  <= LD_EVENT;
            result_r <= 2'd3;
          end else begin
            state_r                                 <= LD_RUN;
            table_valid_r[INDEX_W'(host_channel_r)] <= 1'b1;
          end
        end
        LD_RUN: begin
          if (r_take && (i_m_rresp != RESP_OKAY)) begin
            failed_r <= 1'b1;
          end
          if (reload_report) begin
            state_r  <= LD_SETTLE;
            settle_r <= '0;
          end else if (!(is_reload_r && !failed_r) && ((r_left_r == '0) || failed_r) &&
                       (reads_r == '0) && !ar_valid_r && (cw_count_r == '0)) begin
            state_r  <= LD_EVENT;
            result_r <= failed_r ? 2'd2 : 2'd1;
          end
        end
        LD_EVENT: begin
          if (!ev_valid_r) begin
            ev_valid_r <= 1'b1;
            state_r    <= LD_SETTLE;
            settle_r   <= '0;
          end
        end
        LD_SETTLE: begin
          // The lane drops its reload request after the done pulse, so wait before looking again.
          settle_r <= settle_r + 1'b1;
          if (32'(settle_r) == SETTLE_CYCLES - 1) begin
            state_r <= LD_IDLE;
          end
        end
        default: state_r <= LD_IDLE;
      endcase
    end
  end

  // LOAD PARAMETERS
  always_ff @(posedge i_clk) begin
    if (state_r == LD_IDLE) begin
      if (host_pending_r) begin
        channel_r        <= INDEX_W'(host_channel_r);
        ar_addr_r        <= host_addr_r;
        ar_left_r        <= BEAT_W'(host_words_r) + BEAT_W'(SEC_WORDS);
        r_left_r         <= BEAT_W'(host_words_r) + BEAT_W'(SEC_WORDS);
        r_primary_left_r <= host_words_r;
        inject_r         <= host_inject_r;
        inject_word_r    <= host_inject_word_r;
      end else begin
        channel_r        <= reload_pick;
        ar_addr_r        <= table_addr_view[reload_pick];
        ar_left_r        <= BEAT_W'(table_words_view[reload_pick]) + BEAT_W'(SEC_WORDS);
        r_left_r         <= BEAT_W'(table_words_view[reload_pick]) + BEAT_W'(SEC_WORDS);
        r_primary_left_r <= table_words_view[reload_pick];
        inject_r         <= 1'b0;
        inject_word_r    <= '0;
        why_r            <= WHY_NEVER_LOADED;
      end
      r_word_r <= '0;
    end else if (state_r == LD_CHECK) begin
      lane_r <= channel_lane(channel_r);
      slot_r <= channel_slot(channel_r);
      if (bad_command) begin
        why_r <= WHY_BAD_COMMAND;
      end else if (!host_idle) begin
        why_r <= WHY_NOT_IDLE;
      end else begin
        why_r <= WHY_CODE_BUSY;
      end
      if (!refuse) begin
        table_addr_r[INDEX_W'(host_channel_r)]  <= host_addr_r;
        table_words_r[INDEX_W'(host_channel_r)] <= host_words_r;
      end
    end else if (state_r == LD_RUN) begin
      if (ar_take) begin
        ar_len_r  <= 8'(burst_beats - 1'b1);
        ar_left_r <= ar_left_r - burst_beats;
      end
      if (ar_done) begin
        ar_addr_r <= ar_addr_r + ADDR_W'({ar_len_r + 1'b1, 3'd0});
      end
      if (r_take) begin
        r_left_r <= r_left_r - 1'b1;
        if (r_primary_left_r == WORD_INDEX_W'(1)) begin
          r_word_r <= WORD_INDEX_W'(CODE_WORDS);
        end else begin
          r_word_r <= r_word_r + 1'b1;
        end
        if (r_primary_left_r != '0) begin
          r_primary_left_r <= r_primary_left_r - 1'b1;
        end
      end
      if (r_take && (i_m_rresp != RESP_OKAY)) begin
        why_r <= WHY_AXI_ERROR;
      end
    end
    if (state_r == LD_IDLE && !host_pending_r) begin
      lane_r <= channel_lane(reload_pick);
      slot_r <= channel_slot(reload_pick);
    end
  end

  // READ ADDRESS CHANNEL
  assign o_m_arvalid = ar_valid_r;
  assign o_m_arid    = READ_ID;
  assign o_m_araddr  = ar_addr_r;
  assign o_m_arlen   = ar_len_r;
  assign o_m_arsize  = SIZE_8B;
  assign o_m_arburst = BURST_INCR;
  assign o_m_arcache = CACHE_NORMAL;
  assign o_m_arprot  = 3'b000;

  // READ DATA TO CODE MEMORY
  // Beats after an error response are drained and dropped, never written.
  assign o_m_rready = r_ready_r;
  assign cw_head = cw_buf_r[cw_head_r];
  assign cw_pop = (cw_count_r != '0) && i_cw_ready[cw_head.lane];
  assign cw_push = r_take && (i_m_rresp == RESP_OKAY) && !failed_r && (state_r == LD_RUN);
  assign cw_count_nxt = cw_count_r + 2'(cw_push) - 2'(cw_pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cw_head_r  <= 1'b0;
      cw_count_r <= '0;
      r_ready_r  <= 1'b0;
    end else begin
      if (cw_pop) begin
        cw_head_r <= !cw_head_r;
      end
      cw_count_r <= cw_count_nxt;
      r_ready_r  <= (cw_count_nxt < 2'd2);
    end
  end

  always_ff @(posedge i_clk) begin
    if (r_take) begin
      cw_buf_r[cw_head_r^cw_count_r[0]].addr.slot <= SLOT_W'(slot_r);
      cw_buf_r[cw_head_r^cw_count_r[0]].addr.word <= r_word_r;
      cw_buf_r[cw_head_r^cw_count_r[0]].lane      <= lane_r;
      cw_buf_r[cw_head_r^cw_count_r[0]].data      <= i_m_rdata;
      cw_buf_r[cw_head_r^cw_count_r[0]].corrupt   <= inject_r && (r_word_r == inject_word_r);
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_cw
    assign o_cw_valid[lane]   = (cw_count_r != '0) && (cw_head.lane == 1'(lane));
    assign o_cw_addr[lane]    = cw_head.addr;
    assign o_cw_data[lane]    = cw_head.data;
    assign o_cw_corrupt[lane] = cw_head.corrupt;
  end

  // BUSY CHANNELS
  always_comb begin
    o_load_busy = '0;
    if ((state_r == LD_RUN) || (state_r == LD_CHECK)) begin
      o_load_busy[channel_r] = 1'b1;
    end
  end

  // RESULTS
  always_ff @(posedge i_clk) begin
    if (state_r == LD_EVENT && !ev_valid_r) begin
      ev_r         <= '0;
      ev_r.channel <= 8'(channel_r);
      ev_r.sample  <= i_time;
      if (is_reload_r) begin
        ev_r.code    <= EV_RELOAD_FAIL;
        ev_r.args[0] <= why_r;
      end else if (result_r == 2'd3) begin
        ev_r.code    <= EV_LOAD_REFUSED;
        ev_r.args[0] <= why_r;
      end else if (result_r == 2'd2) begin
        ev_r.code    <= EV_LOAD_ERROR;
        ev_r.args[0] <= 32'(host_words_r);
      end else begin
        ev_r.code    <= EV_LOAD_DONE;
        ev_r.args[0] <= 32'(host_words_r);
      end
    end
  end

  assign o_ev_valid = ev_valid_r;
  assign o_ev       = ev_r;

  always_comb begin
    logic finish;
    finish = (state_r == LD_EVENT) && !ev_valid_r;
    o_load_result_valid = finish && !is_reload_r;
    o_load_result = result_r;
    o_flag_done = finish && !is_reload_r && (result_r == 2'd1);
    o_flag_failed = finish && !is_reload_r && (result_r != 2'd1);
    o_flag_reload_failed = finish && is_reload_r && failed_r;
    o_err_read           = finish && failed_r && (is_reload_r ? (why_r == WHY_AXI_ERROR) :
                                                                (result_r == 2'd2));
    o_err_refused = finish && !is_reload_r && (result_r == 2'd3);
    for (int lane = 0; lane < LANES; lane++) begin
      o_reload_done[lane] = ((finish && is_reload_r) || reload_report) && (lane_r == 1'(lane));
      o_reload_slot[lane] = slot_r;
      o_reload_ok[lane]   = !failed_r;
    end
  end

  // UNUSED INPUTS
  logic unused;
  assign unused = ^{i_m_rid, i_load_addr[2:0]};

  // ASSERTIONS
`ifndef SYNTHESIS
  // The flag starts low so the first clock edge checks nothing.
  // verilator lint_off PROCASSINIT
  logic in_reset_r = 1'b0;
  // verilator lint_on PROCASSINIT
  always_ff @(posedge i_clk) in_reset_r <= !i_rst_n;
  a_quiet_in_reset :
  assert property (@(posedge i_clk) in_reset_r |-> !o_m_arvalid && !o_m_rready);
  a_rready_follows_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !in_reset_r |-> o_m_rready == (cw_count_r < 2'd2));
  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_arvalid && !i_m_arready |=> o_m_arvalid && $stable(
      o_m_araddr
  ) && $stable(
      o_m_arlen
  ));
  a_ar_no_4k_cross :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_arvalid |-> (13'(o_m_araddr[11:0]) + 13'((32'(o_m_arlen) + 1) * 8)) <= 13'd4096);
  a_reads_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) reads_r <= READ_W'(MAX_READS));
  a_r_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_m_rvalid |-> reads_r != '0);
  a_r_ready_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_m_rready |-> cw_count_r < 2'd2);
  a_cw_buffer_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cw_count_r <= 2'd2);
  a_one_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_load_busy));

  // The bound rests on the lane's code memory, whose write port wins one spare cycle in four.
  a_report_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == LD_RUN) && is_reload_r && !failed_r && report_due |-> drained);
  logic [REPORT_W:0] since_last_beat_r;

  always_ff @(posedge i_clk) begin
    if (last_beat) begin
      since_last_beat_r <= '0;
    end else if (since_last_beat_r != '1) begin
      since_last_beat_r <= since_last_beat_r + 1'b1;
    end
  end

  a_report_after_last_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    reload_report |-> (32'(since_last_beat_r) == REPORT_CYCLES - 1));
  a_event_not_for_good_reload :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == LD_EVENT) |-> !(is_reload_r && !failed_r));
`endif

endmodule

// AXI4 write engine with one INCR burst per record and up to MAX_WRITES outstanding.
module mls_dma_axi_wr
  import mls_axi_pkg::*;
#(
    parameter int unsigned RINGS  = 3,
    parameter int unsigned SLOT_W = 3
) (
    input logic i_clk,
    input logic i_rst_n,

    // RECORD REQUESTS
    input  logic              i_req_valid,
    output logic              o_req_ready,
    input  logic [       1:0] i_req_ring,
    input  logic [ADDR_W-1:0] i_req_addr,
    input  logic [SLOT_W-1:0] i_req_slot,
    input  logic [       3:0] i_req_len,    // beats minus one, 7 or 15

    // STAGE READ PORT
    output logic [ RINGS-1:0] o_rd_en,
    output logic [SLOT_W-1:0] o_rd_slot,
    output logic [       1:0] o_rd_word,
    input  logic [     255:0] i_rd_data[RINGS],

    // COMPLETION
    output logic              o_w_done,   // last beat of a record sent
    output logic [       1:0] o_w_ring,
    output logic [SLOT_W-1:0] o_w_slot,
    output logic              o_b_valid,
    output logic [       1:0] o_b_ring,
    output logic              o_b_ok,

    // AXI4 WRITE CHANNELS
    output logic                o_m_awvalid,
    input  logic                i_m_awready,
    output logic [    ID_W-1:0] o_m_awid,
    output logic [  ADDR_W-1:0] o_m_awaddr,
    output logic [         7:0] o_m_awlen,
    output logic [         2:0] o_m_awsize,
    output logic [         1:0] o_m_awburst,
    output logic [         3:0] o_m_awcache,
    output logic [         2:0] o_m_awprot,
    output logic                o_m_wvalid,
    input  logic                i_m_wready,
    output logic [  DATA_W-1:0] o_m_wdata,
    output logic [DATA_W/8-1:0] o_m_wstrb,
    output logic                o_m_wlast,
    input  logic                i_m_bvalid,
    output logic                o_m_bready,
    input  logic [    ID_W-1:0] i_m_bid,
    input  logic [         1:0] i_m_bresp
);

  localparam int unsigned COUNT_W = $clog2(MAX_WRITES + 1);
  localparam int unsigned QUEUE_W = $clog2(MAX_WRITES);
  localparam logic [3:0] CACHE_NORMAL = 4'b0011;
  localparam int unsigned RING_W = 2;
  localparam int unsigned RING_SLOTS = 1 << RING_W;

  typedef struct packed {
    logic [1:0]        ring;
    logic [SLOT_W-1:0] slot;
    logic [3:0]        len;
  } burst_t;  // width follows SLOT_W

  // ADDRESS CHANNEL
  logic                        aw_valid_r;
  burst_t                      aw_burst_r;
  logic   [ ADDR_W-1:0]        aw_addr_r;
  logic   [COUNT_W-1:0]        outstanding_r;
  logic                        aw_take;
  logic                        aw_done;
  logic                        b_take;

  // DATA ORDER QUEUE
  burst_t                      queue_r                                               [MAX_WRITES];
  logic   [  QUEUE_W:0]        q_head_r;
  logic   [  QUEUE_W:0]        q_tail_r;
  logic                        q_empty;

  // DATA STREAM
  logic                        w_active_r;
  burst_t                      w_burst_r;
  logic   [        3:0]        w_beat_r;
  logic   [        1:0]        w_rd_word_r;
  logic                        w_rd_all_r;  // every word of the record has been read
  logic                        rd_pending_r;
  logic   [ RING_W-1:0]        rd_ring_r;
  logic   [      255:0]        rd_view                                               [RING_SLOTS];
  logic   [        1:0][255:0] buf_r;
  logic                        buf_head_r;
  logic   [        1:0]        buf_count_r;
  logic                        rd_issue;
  logic                        w_start;
  logic                        w_take;
  logic                        w_last;
  logic                        buf_pop;
  logic   [      255:0]        buf_word;

  // NEXT STREAM STATE
  logic                        w_active_nxt;
  logic   [        3:0]        w_beat_nxt;
  logic   [        3:0]        w_len_nxt;
  logic                        buf_head_nxt;
  logic   [        1:0]        buf_count_nxt;
  logic                        buf_fill;
  logic   [      255:0]        word_nxt;

  // BUS REGISTERS
  logic                        w_valid_r;
  logic   [ DATA_W-1:0]        w_data_r;
  logic                        w_last_r;
  logic                        b_ready_r;

  // ADDRESS CHANNEL
  assign o_req_ready = i_rst_n && !aw_valid_r && (outstanding_r < COUNT_W'(MAX_WRITES));
  assign aw_take     = i_req_valid && o_req_ready;
  assign aw_done     = aw_valid_r && i_m_awready;
  assign b_take      = i_m_bvalid && o_m_bready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_valid_r    <= 1'b0;
      outstanding_r <= '0;
    end else begin
      if (aw_take) begin
        aw_valid_r <= 1'b1;
      end else if (aw_done) begin
        aw_valid_r <= 1'b0;
      end
      outstanding_r <= outstanding_r + COUNT_W'(aw_take) - COUNT_W'(b_take);
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_take) begin
      aw_addr_r       <= i_req_addr;
      aw_burst_r.ring <= i_req_ring;
      aw_burst_r.slot <= i_req_slot;
      aw_burst_r.len  <= i_req_len;
    end
  end

  assign o_m_awvalid = aw_valid_r;
  assign o_m_awid    = ID_W'(aw_burst_r.ring);
  assign o_m_awaddr  = aw_addr_r;
  assign o_m_awlen   = 8'(aw_burst_r.len);
  assign o_m_awsize  = SIZE_8B;
  assign o_m_awburst = BURST_INCR;
  assign o_m_awcache = CACHE_NORMAL;
  assign o_m_awprot  = 3'b000;

  // DATA ORDER QUEUE
  // Data follows its address handshake, so a slave never sees W ahead of AW.
  assign q_empty = (q_head_r == q_tail_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      q_head_r <= '0;
      q_tail_r <= '0;
    end else begin
      if (aw_done) begin
        q_tail_r <= q_tail_r + 1'b1;
      end
      if (!w_active_r && !q_empty) begin
        q_head_r <= q_head_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_done) begin
      queue_r[q_tail_r[QUEUE_W-1:0]] <= aw_burst_r;
    end
  end

  // WORD READS
  assign rd_issue  = w_active_r && !w_rd_all_r && !rd_pending_r &&
                     ((buf_count_r + 2'(rd_pending_r)) < 2'd2);
  assign o_rd_slot = w_burst_r.slot;
  assign o_rd_word = w_rd_word_r;

  always_comb begin
    o_rd_en = '0;
    o_rd_en[w_burst_r.ring] = rd_issue;
  end

  // BEAT STREAM
  assign buf_word = buf_r[buf_head_r];
  assign w_start  = !w_active_r && !q_empty;
  assign w_take   = w_valid_r && i_m_wready;
  assign w_last   = w_take && w_last_r;
  assign buf_pop  = w_take && (w_beat_r[1:0] == 2'd3);

  // The bus registers take the beat that the stream state will present in the
  // next cycle, with the word being read in bypassed. W then keeps the
  // cycle timing it had as a decode of the buffer.
  always_comb begin
    w_active_nxt = w_active_r;
    w_beat_nxt   = w_beat_r;
    w_len_nxt    = w_burst_r.len;
    if (w_start) begin
      w_active_nxt = 1'b1;
      w_beat_nxt   = '0;
      w_len_nxt    = queue_r[q_head_r[QUEUE_W-1:0]].len;
    end else begin
      if (w_last) begin
        w_active_nxt = 1'b0;
      end
      if (w_take) begin
        w_beat_nxt = w_beat_r + 1'b1;
      end
    end

    buf_head_nxt  = buf_head_r ^ buf_pop;
    buf_count_nxt = buf_count_r + 2'(rd_pending_r) - 2'(buf_pop);
    buf_fill      = buf_head_r ^ buf_count_r[0];
    word_nxt      = buf_r[buf_head_nxt];
    if (rd_pending_r && (buf_fill == buf_head_nxt)) begin
      word_nxt = rd_view[rd_ring_r];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_active_r   <= 1'b0;
      w_beat_r     <= '0;
      w_rd_word_r  <= '0;
      w_rd_all_r   <= 1'b0;
      rd_pending_r <= 1'b0;
      buf_head_r   <= 1'b0;
      buf_count_r  <= '0;
    end else begin
      rd_pending_r <= rd_issue;
      w_active_r   <= w_active_nxt;
      w_beat_r     <= w_beat_nxt;
      buf_head_r   <= buf_head_nxt;
      buf_count_r  <= buf_count_nxt;
      if (w_start) begin
        w_rd_word_r <= '0;
        w_rd_all_r  <= 1'b0;
      end
      if (rd_issue) begin
        w_rd_word_r <= w_rd_word_r + 1'b1;
        w_rd_all_r  <= (w_rd_word_r == w_burst_r.len[3:2]);
      end
    end
  end

  // The spare ring number reads zero, so the stage read stays inside the array.
  for (genvar r = 0; r < RING_SLOTS; r++) begin : g_rd_view
    if (r < RINGS) begin : g_ring
      assign rd_view[r] = i_rd_data[r];
    end else begin : g_spare
      assign rd_view[r] = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (w_start) begin
      w_burst_r <= queue_r[q_head_r[QUEUE_W-1:0]];
    end
    rd_ring_r <= w_burst_r.ring;
    if (rd_pending_r) begin
      buf_r[buf_head_r^buf_count_r[0]] <= rd_view[rd_ring_r];
    end
  end

  // W CHANNEL
  // WLAST is a control output, so it is reset and held low outside a burst.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_valid_r <= 1'b0;
      w_last_r  <= 1'b0;
    end else begin
      w_valid_r <= w_active_nxt && (buf_count_nxt != '0);
      w_last_r  <= w_active_nxt && (w_beat_nxt == w_len_nxt);
    end
  end

  always_ff @(posedge i_clk) begin
    w_data_r <= word_nxt[64*w_beat_nxt[1:0]+:64];
  end

  assign o_m_wvalid = w_valid_r;
  assign o_m_wdata  = w_data_r;
  assign o_m_wstrb  = '1;
  assign o_m_wlast  = w_last_r;
  assign o_w_done   = w_last;
  assign o_w_ring   = w_burst_r.ring;
  assign o_w_slot   = w_burst_r.slot;

  // RESPONSES
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_ready_r <= 1'b0;
    end else begin
      b_ready_r <= 1'b1;
    end
  end

  assign o_m_bready = b_ready_r;
  assign o_b_valid  = b_take;
  assign o_b_ring   = i_m_bid[1:0];
  assign o_b_ok     = (i_m_bresp == RESP_OKAY);

  // UNUSED INPUTS
  logic unused;
  assign unused = ^i_m_bid[ID_W-1:2];

  // ASSERTIONS
`ifndef SYNTHESIS
  // The flag starts low so the first clock edge checks nothing.
  // verilator lint_off PROCASSINIT
  logic in_reset_r = 1'b0;
  // verilator lint_on PROCASSINIT
  always_ff @(posedge i_clk) in_reset_r <= !i_rst_n;
  a_quiet_in_reset :
  assert property (@(posedge i_clk) in_reset_r |-> !o_m_awvalid && !o_m_wvalid && !o_m_bready);
  a_bready_after_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !in_reset_r |-> o_m_bready);
  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_awvalid && !i_m_awready |=> o_m_awvalid && $stable(
      o_m_awaddr
  ) && $stable(
      o_m_awlen
  ));
  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_wvalid && !i_m_wready |=> o_m_wvalid && $stable(
      o_m_wdata
  ) && $stable(
      o_m_wlast
  ));
  a_w_matches_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (w_valid_r == (w_active_r && (buf_count_r != '0))) &&
    (!w_valid_r || ((w_last_r == (w_beat_r == w_burst_r.len)) &&
                    (w_data_r == buf_word[64*w_beat_r[1:0]+:64]))));
  a_outstanding_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) outstanding_r <= COUNT_W'(MAX_WRITES));
  a_no_4k_cross :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_awvalid |-> (13'(o_m_awaddr[11:0]) + 13'((32'(o_m_awlen) + 1) * 8)) <= 13'd4096);
  a_buffer_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) buf_count_r <= 2'd2);
  a_b_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_m_bvalid |-> outstanding_r != '0);
`endif

endmodule

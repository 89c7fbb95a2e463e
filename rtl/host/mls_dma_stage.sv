// Record staging buffer of one ring, four beats per RAM word.
module mls_dma_stage #(
    parameter int unsigned REC_WORDS = 4,  // RAM words per record, a power of two
    parameter int unsigned DEPTH = 8,  // records, a power of two
    localparam int unsigned WORD_W = (REC_WORDS > 1) ? $clog2(REC_WORDS) : 1,
    localparam int unsigned SLOT_W = $clog2(DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,

    // RECORD IN
    input  logic                        i_push,
    input  logic [REC_WORDS-1:0][255:0] i_rec,
    input  logic [     WORD_W:0]        i_used,  // words that carry data, the rest read as zero
    output logic                        o_ready,

    // HEAD RECORD
    output logic              o_head_valid,
    output logic [SLOT_W-1:0] o_head_slot,
    output logic              o_head_alone,  // no earlier record still to be read
    output logic              o_next_valid,  // a record is at the head or still being written
    output logic [SLOT_W-1:0] o_tail_slot,   // slot of the record being taken
    output logic [  SLOT_W:0] o_unpopped,    // records taken and not yet issued or dropped
    input  logic              i_head_pop,
    input  logic              i_free,

    // READ PORT
    input  logic              i_rd_en,
    input  logic [SLOT_W-1:0] i_rd_slot,
    input  logic [WORD_W-1:0] i_rd_word,
    output logic [     255:0] o_rd_data
);

  localparam int unsigned RAM_WORDS = DEPTH * REC_WORDS;
  localparam int unsigned RAM_ADDR_W = $clog2(RAM_WORDS);

  // POINTERS
  logic [      SLOT_W:0]        tail_r;
  logic [      SLOT_W:0]        head_r;
  logic [      SLOT_W:0]        free_r;
  logic [      SLOT_W:0]        filled;

  // HOLD REGISTER
  logic                         hold_valid_r;
  logic [ REC_WORDS-1:0][255:0] hold_r;
  logic [    WORD_W-1:0]        hold_word_r;
  logic [      WORD_W:0]        hold_used_r;
  logic [      WORD_W:0]        used_r       [DEPTH];

  // RAM PORTS
  logic                         ram_we;
  logic [RAM_ADDR_W-1:0]        ram_waddr;
  logic [         255:0]        ram_wdata;
  logic [RAM_ADDR_W-1:0]        ram_raddr;
  logic [         255:0]        ram_rdata;
  logic                         zero_r;
  logic                         commit;
  logic                         hold_last;

  assign filled = tail_r - free_r;
  assign o_ready = i_rst_n && !hold_valid_r && (filled < (SLOT_W + 1)'(DEPTH));

  // WORD WRITES
  // Word 0 goes straight to the RAM, so a one-word record never occupies the hold register.
  assign hold_last = hold_valid_r && ((WORD_W + 1)'(hold_word_r) == hold_used_r - 1'b1);

  always_comb begin
    ram_we    = 1'b0;
    ram_waddr = RAM_ADDR_W'({tail_r[SLOT_W-1:0], {WORD_W{1'b0}}});
    ram_wdata = i_rec[0];
    commit    = 1'b0;
    if (hold_valid_r) begin
      ram_we    = 1'b1;
      ram_waddr = RAM_ADDR_W'({tail_r[SLOT_W-1:0], hold_word_r});
      ram_wdata = hold_r[hold_word_r];
      commit    = hold_last;
    end else if (i_push) begin
      ram_we = 1'b1;
      commit = (i_used <= (WORD_W + 1)'(1));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_valid_r <= 1'b0;
      hold_word_r  <= '0;
      hold_used_r  <= '0;
    end else if (hold_valid_r) begin
      hold_word_r <= hold_word_r + 1'b1;
      if (hold_last) begin
        hold_valid_r <= 1'b0;
      end
    end else if (i_push && (i_used > (WORD_W + 1)'(1))) begin
      hold_valid_r <= 1'b1;
      hold_word_r  <= WORD_W'(1);
      hold_used_r  <= i_used;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!hold_valid_r && i_push) begin
      hold_r                     <= i_rec;
      used_r[tail_r[SLOT_W-1:0]] <= i_used;
    end
  end

  // POINTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tail_r <= '0;
      head_r <= '0;
      free_r <= '0;
    end else begin
      if (commit) begin
        tail_r <= tail_r + 1'b1;
      end
      if (i_head_pop) begin
        head_r <= head_r + 1'b1;
      end
      if (i_free) begin
        free_r <= free_r + 1'b1;
      end
    end
  end

  assign o_head_valid = (head_r != tail_r);
  assign o_head_slot = head_r[SLOT_W-1:0];
  assign o_head_alone = (free_r == head_r);

  // A record in the hold register sits in the tail slot, which is the head slot when the stage
  // holds nothing else.
  assign o_next_valid = o_head_valid || hold_valid_r;
  assign o_tail_slot = tail_r[SLOT_W-1:0];
  assign o_unpopped = tail_r - head_r;

  // STORAGE
  assign ram_raddr = RAM_ADDR_W'({i_rd_slot, i_rd_word});

  mls_ram_1r1w #(
      .WORDS(RAM_WORDS),
      .WIDTH(256)
  ) u_ram (
      .i_clk  (i_clk),
      .i_we   (ram_we),
      .i_waddr(ram_waddr),
      .i_wdata(ram_wdata),
      .i_re   (i_rd_en),
      .i_raddr(ram_raddr),
      .o_rdata(ram_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (i_rd_en) begin
      zero_r <= ((WORD_W + 1)'(i_rd_word) >= used_r[i_rd_slot]);
    end
  end

  assign o_rd_data = zero_r ? '0 : ram_rdata;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_push_when_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> o_ready);
  a_used_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_push |-> (i_used >= (WORD_W + 1)'(1)) && (i_used <= (WORD_W + 1)'(REC_WORDS)));
  a_pop_when_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_head_pop |-> o_head_valid);
  a_free_behind_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_free |-> (free_r != head_r) || i_head_pop);
  a_filled_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) filled <= (SLOT_W + 1)'(DEPTH));
`endif

endmodule

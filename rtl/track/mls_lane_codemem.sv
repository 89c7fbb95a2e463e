// Code memory of one lane with per-half parity and the spare-cycle arbiter.
module mls_lane_codemem
  import mls_pkg::*;
#(
    parameter int unsigned CODE_WORDS   = 32,
    parameter int unsigned CODE_READERS = 3
) (
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  logic       i_lane_valid,
    input  code_addr_t i_lane_addr,
    output code_word_t o_lane_word,
    output logic       o_lane_pilot_ok,
    output logic       o_lane_data_ok,
    input  logic       i_cw_valid,
    output logic       o_cw_ready,
    input  code_addr_t i_cw_addr,
    input  code_word_t i_cw_data,
    input  logic       i_cw_corrupt,
    input  logic       i_cr_valid     [CODE_READERS],
    output logic       o_cr_ready     [CODE_READERS],
    input  code_addr_t i_cr_addr      [CODE_READERS],
    output logic       o_cr_rvalid    [CODE_READERS],
    output code_word_t o_cr_rdata,
    output logic       o_cr_ok                         // both halves of o_cr_rdata pass parity
);

  localparam int unsigned AREA_WORDS = 1 << $clog2(CODE_WORDS + SEC_WORDS);
  localparam int unsigned AREA_W = $clog2(AREA_WORDS);
  localparam int unsigned MEM_WORDS = SLOTS * AREA_WORDS;
  localparam int unsigned MEM_ADDR_W = SLOT_W + AREA_W;
  localparam int unsigned PARITY_W = 2;
  localparam int unsigned MEM_WIDTH = $bits(code_word_t) + PARITY_W;
  localparam int unsigned REQUESTERS = CODE_READERS + 1;  // the DMA write port is requester 0
  localparam int unsigned REQ_W = $clog2(REQUESTERS);
  localparam int unsigned HOLD = 2;  // words the DMA can hand over ahead of a spare cycle

  // WRITE HOLD
  // Every accepted word waits here for a spare cycle that the write port wins, so the arbiter sees
  // no DMA input in the cycle of the request. Two entries keep one word a cycle flowing. A read of
  // a waiting word's address returns the waiting word, so readers never see the word the DMA has
  // already handed over as missing.
  logic [  MEM_ADDR_W-1:0] hold_addr_r    [HOLD];
  logic [   MEM_WIDTH-1:0] hold_data_r    [HOLD];
  logic [             1:0] hold_count_r;
  logic [             1:0] hold_count_nxt;
  logic                    hold_head_r;
  logic                    hold_tail;
  logic                    from_hold;
  logic                    cw_ready_r;
  logic                    accept;
  logic                    push;
  logic                    pop;

  // REQUEST VECTOR
  // The grant, and with it every reader's ready, comes from registers alone, so no path runs from
  // a port of the lane to the ready. A reader's request is seen a cycle after its valid, and a
  // request that was taken in the cycle before is not taken again. A ready can meet a valid that
  // has since dropped, and then nothing is read for that reader.
  logic [CODE_READERS-1:0] cr_valid_r;
  logic [CODE_READERS-1:0] rvalid_r;
  logic [  REQUESTERS-1:0] request;
  logic [  REQUESTERS-1:0] grant;
  logic [       REQ_W-1:0] first_r;
  logic [       REQ_W-1:0] first_nxt;
  logic                    spare;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cr_valid_r <= '0;
    end else begin
      for (int r = 0; r < int'(CODE_READERS); r++) begin
        cr_valid_r[r] <= i_cr_valid[r];
      end
    end
  end

  always_comb begin
    request[0] = from_hold;
    for (int r = 0; r < int'(CODE_READERS); r++) begin
      request[r+1] = cr_valid_r[r] && !rvalid_r[r];
    end
  end

  assign spare = !i_lane_valid;

  // ROUND ROBIN FROM first_r
  always_comb begin
    logic             found;
    logic [  REQ_W:0] position;
    logic [REQ_W-1:0] candidate;
    grant = '0;
    found = 1'b0;
    first_nxt = first_r;
    for (int k = 0; k < int'(REQUESTERS); k++) begin
      position = {1'b0, first_r} + (REQ_W + 1)'(k);
      if (32'(position) >= REQUESTERS) begin
        position = position - (REQ_W + 1)'(REQUESTERS);
      end
      candidate = position[REQ_W-1:0];
      if (spare && !found && request[candidate]) begin
        found = 1'b1;
        grant[candidate] = 1'b1;
        first_nxt = (32'(candidate) == REQUESTERS - 1) ? '0 : candidate + REQ_W'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_r <= '0;
    end else begin
      first_r <= first_nxt;
    end
  end

  // PORT SELECT
  logic                        mem_en;
  logic                        mem_we;
  logic       [MEM_ADDR_W-1:0] mem_addr;
  logic       [ MEM_WIDTH-1:0] mem_wdata;
  logic       [ MEM_WIDTH-1:0] mem_rdata;
  logic       [  PARITY_W-1:0] write_parity;
  code_addr_t                  reader_addr;

  function automatic logic [MEM_ADDR_W-1:0] flat_addr(input code_addr_t addr);
    return {addr.slot, addr.word[AREA_W-1:0]};
  endfunction

  always_comb begin
    reader_addr = i_cr_addr[0];
    for (int r = 0; r < int'(CODE_READERS); r++) begin
      if (grant[r+1]) begin
        reader_addr = i_cr_addr[r];
      end
    end
  end

  assign write_parity = {^i_cw_data.pilot, ^i_cw_data.data} ^ {PARITY_W{i_cw_corrupt}};
  assign mem_en       = i_lane_valid || (grant != '0);
  assign mem_we       = grant[0];
  assign mem_wdata    = hold_data_r[hold_head_r];

  always_comb begin
    if (i_lane_valid) begin
      mem_addr = flat_addr(i_lane_addr);
    end else if (grant[0]) begin
      mem_addr = hold_addr_r[hold_head_r];
    end else begin
      mem_addr = flat_addr(reader_addr);
    end
  end

  // HOLD CONTROL
  assign from_hold      = hold_count_r != '0;
  assign accept         = i_cw_valid && cw_ready_r;
  assign pop            = grant[0];
  assign push           = accept;
  assign hold_tail      = hold_head_r ^ hold_count_r[0];
  assign hold_count_nxt = hold_count_r + 2'(push) - 2'(pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_count_r <= '0;
      hold_head_r  <= 1'b0;
      cw_ready_r   <= 1'b0;
    end else begin
      hold_count_r <= hold_count_nxt;
      cw_ready_r   <= hold_count_nxt < 2'(HOLD);
      if (pop) begin
        hold_head_r <= !hold_head_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (push) begin
      hold_addr_r[hold_tail] <= flat_addr(i_cw_addr);
      hold_data_r[hold_tail] <= {write_parity, i_cw_data};
    end
  end

  // READS OF WAITING WORDS
  // The read address is compared in the cycle after the read, beside the macro's access. The
  // entries that held a word in the read cycle still hold it, because a read cycle writes no word
  // out of the hold and a new word goes to a free entry.
  logic                  read_now;
  logic                  read_r;
  logic [MEM_ADDR_W-1:0] read_addr_r;
  logic [      HOLD-1:0] read_live_r;
  logic [      HOLD-1:0] hold_live;
  logic [      HOLD-1:0] forward_match;
  logic                  forward_index;
  logic [ MEM_WIDTH-1:0] read_data;

  assign read_now = mem_en && !mem_we;

  always_comb begin
    for (int k = 0; k < int'(HOLD); k++) begin
      hold_live[k] = (hold_count_r == 2'(HOLD)) || ((hold_count_r == 2'd1) && (1'(k) == hold_head_r));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_r      <= 1'b0;
      read_live_r <= '0;
    end else begin
      read_r      <= read_now;
      read_live_r <= hold_live;
    end
  end

  always_ff @(posedge i_clk) begin
    read_addr_r <= mem_addr;
  end

  always_comb begin
    for (int k = 0; k < int'(HOLD); k++) begin
      forward_match[k] = read_r && read_live_r[k] && (hold_addr_r[k] == read_addr_r);
    end
  end

  // the newer of two matching words is the tail
  assign forward_index = (forward_match[!hold_head_r] && (read_live_r == '1)) ? !hold_head_r
                                                                                : hold_head_r;
  assign read_data = (forward_match != '0) ? hold_data_r[forward_index] : mem_rdata;

  mls_ram_1p #(
      .WORDS(MEM_WORDS),
      .WIDTH(MEM_WIDTH)
  ) u_ram (
      .i_clk  (i_clk),
      .i_en   (mem_en),
      .i_we   (mem_we),
      .i_addr (mem_addr),
      .i_wdata(mem_wdata),
      .o_rdata(mem_rdata)
  );

  // READ DATA AND PARITY CHECK
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rvalid_r <= '0;
    end else begin
      for (int r = 0; r < int'(CODE_READERS); r++) begin
        rvalid_r[r] <= grant[r+1] && i_cr_valid[r];
      end
    end
  end

  always_comb begin
    for (int r = 0; r < int'(CODE_READERS); r++) begin
      o_cr_ready[r]  = grant[r+1];
      o_cr_rvalid[r] = rvalid_r[r];
    end
  end

  assign o_cw_ready      = cw_ready_r;
  assign o_cr_rdata      = read_data[$bits(code_word_t)-1:0];
  assign o_lane_word     = read_data[$bits(code_word_t)-1:0];
  assign o_lane_pilot_ok = ~^{read_data[MEM_WIDTH-1], o_lane_word.pilot};
  assign o_lane_data_ok  = ~^{read_data[MEM_WIDTH-2], o_lane_word.data};
  assign o_cr_ok         = o_lane_pilot_ok && o_lane_data_ok;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [CODE_READERS-1:0] cr_valid_now;

  always_comb begin
    for (int r = 0; r < int'(CODE_READERS); r++) begin
      cr_valid_now[r] = i_cr_valid[r];
    end
  end

  property p_one_grant;
    @(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        grant
    );
  endproperty
  a_one_grant :
  assert property (p_one_grant);

  property p_no_grant_in_lane_cycle;
    @(posedge i_clk) disable iff (!i_rst_n) i_lane_valid |-> (grant == '0);
  endproperty
  a_no_grant_in_lane_cycle :
  assert property (p_no_grant_in_lane_cycle);

  property p_grant_needs_request;
    @(posedge i_clk) disable iff (!i_rst_n) (grant & ~request) == '0;
  endproperty
  a_grant_needs_request :
  assert property (p_grant_needs_request);

  property p_spare_cycle_used;
    @(posedge i_clk) disable iff (!i_rst_n) (spare && (request != '0)) |-> (grant != '0);
  endproperty
  a_spare_cycle_used :
  assert property (p_spare_cycle_used);

  property p_read_data_follows;
    @(posedge i_clk) disable iff (!i_rst_n) rvalid_r == ($past(
        grant[REQUESTERS-1:1]
    ) & $past(
        cr_valid_now
    ));
  endproperty
  a_read_data_follows :
  assert property (p_read_data_follows);

  property p_no_grant_in_reset;
    @(posedge i_clk) !i_rst_n |=> (grant == '0);
  endproperty
  a_no_grant_in_reset :
  assert property (p_no_grant_in_reset);

  property p_hold_room;
    @(posedge i_clk) disable iff (!i_rst_n) accept |-> (hold_count_r < 2'(HOLD));
  endproperty
  a_hold_room :
  assert property (p_hold_room);

  property p_hold_bound;
    @(posedge i_clk) disable iff (!i_rst_n) hold_count_r <= 2'(HOLD);
  endproperty
  a_hold_bound :
  assert property (p_hold_bound);

  property p_write_addr_in_area;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_cw_valid |-> (32'(i_cw_addr.word) < CODE_WORDS + SEC_WORDS);
  endproperty
  a_write_addr_in_area :
  assert property (p_write_addr_in_area);

  property p_lane_addr_in_area;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_lane_valid |-> (32'(i_lane_addr.word) < CODE_WORDS + SEC_WORDS);
  endproperty
  a_lane_addr_in_area :
  assert property (p_lane_addr_in_area);
`endif

endmodule

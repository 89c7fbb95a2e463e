// Asynchronous FIFO with gray-coded pointers and per-side resets.
module mls_cdc_fifo #(
    parameter  int unsigned WIDTH  = 9,
    parameter  int unsigned DEPTH  = 16,
    localparam int unsigned ADDR_W = $clog2(DEPTH),
    localparam int unsigned PTR_W  = ADDR_W + 1
) (
    // WRITE SIDE
    input  logic             i_wr_clk,
    input  logic             i_wr_rst_n,
    input  logic             i_wr_valid,
    input  logic [WIDTH-1:0] i_wr_data,
    output logic             o_wr_full,
    output logic             o_wr_up,

    // READ SIDE
    input  logic             i_rd_clk,
    input  logic             i_rd_rst_n,
    input  logic             i_rd_pop,
    output logic [WIDTH-1:0] o_rd_data,
    output logic [PTR_W-1:0] o_rd_fill,
    output logic             o_rd_up
);

  // STORAGE
  logic [WIDTH-1:0] mem_r         [DEPTH];

  // WRITE SIDE STATE
  logic             rd_req_sync;
  logic             wr_up_r;
  logic [PTR_W-1:0] wr_bin_r;
  logic [PTR_W-1:0] wr_bin_nxt;
  logic [PTR_W-1:0] wr_gray_r;
  logic [PTR_W-1:0] wr_gray_nxt;
  logic [PTR_W-1:0] rd_gray_wsync;
  logic [PTR_W-1:0] rd_bin_wsync;
  logic             wr_push;

  // READ SIDE STATE
  logic             rd_req_r;
  logic             rd_req_nxt;
  logic             wr_up_sync;
  logic             rd_up;
  logic [PTR_W-1:0] rd_bin_r;
  logic [PTR_W-1:0] rd_bin_nxt;
  logic [PTR_W-1:0] rd_gray_r;
  logic [PTR_W-1:0] rd_gray_nxt;
  logic [PTR_W-1:0] wr_gray_rsync;
  logic [PTR_W-1:0] wr_bin_rsync;

  function automatic logic [PTR_W-1:0] gray_to_bin(input logic [PTR_W-1:0] gray);
    logic [PTR_W-1:0] bin;
    bin[PTR_W-1] = gray[PTR_W-1];
    for (int bit_index = PTR_W - 2; bit_index >= 0; bit_index--) begin
      bin[bit_index] = bin[bit_index+1] ^ gray[bit_index];
    end
    return bin;
  endfunction

  // CORE ALIVE FLAG INTO THE WRITE DOMAIN
  mls_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_rd_req_sync (
      .i_clk  (i_wr_clk),
      .i_rst_n(i_wr_rst_n),
      .i_d    (rd_req_r),
      .o_q    (rd_req_sync)
  );

  mls_sync #(
      .WIDTH      (PTR_W),
      .RESET_VALUE('0)
  ) u_rd_ptr_sync (
      .i_clk  (i_wr_clk),
      .i_rst_n(i_wr_rst_n),
      .i_d    (rd_gray_r),
      .o_q    (rd_gray_wsync)
  );

  // WRITE POINTER
  assign rd_bin_wsync = gray_to_bin(rd_gray_wsync);
  assign o_wr_full    = (wr_bin_r[ADDR_W-1:0] == rd_bin_wsync[ADDR_W-1:0])
                     && (wr_bin_r[ADDR_W] != rd_bin_wsync[ADDR_W]);
  assign o_wr_up = wr_up_r;
  assign wr_push = i_wr_valid && wr_up_r && !o_wr_full;

  always_comb begin
    wr_bin_nxt = wr_bin_r;
    if (!wr_up_r) begin
      wr_bin_nxt = '0;
    end else if (wr_push) begin
      wr_bin_nxt = wr_bin_r + PTR_W'(1);
    end
    wr_gray_nxt = wr_bin_nxt ^ (wr_bin_nxt >> 1);
  end

  // The write side leaves its pointers cleared until the core has been seen
  // both in and out of reset, so a short core reset cannot strand a stale
  // write pointer against a cleared read pointer.
  always_ff @(posedge i_wr_clk) begin
    if (!i_wr_rst_n) begin
      wr_up_r   <= 1'b0;
      wr_bin_r  <= '0;
      wr_gray_r <= '0;
    end else begin
      wr_up_r   <= rd_req_sync;
      wr_bin_r  <= wr_bin_nxt;
      wr_gray_r <= wr_gray_nxt;
    end
  end

  always_ff @(posedge i_wr_clk) begin
    if (wr_push) begin
      mem_r[wr_bin_r[ADDR_W-1:0]] <= i_wr_data;
    end
  end

  // WRITE SIDE STATE INTO THE READ DOMAIN
  // The up flag resets high so that the core waits for a genuine low from the
  // write side before it raises its request.
  mls_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_wr_up_sync (
      .i_clk  (i_rd_clk),
      .i_rst_n(i_rd_rst_n),
      .i_d    (wr_up_r),
      .o_q    (wr_up_sync)
  );

  mls_sync #(
      .WIDTH      (PTR_W),
      .RESET_VALUE('0)
  ) u_wr_ptr_sync (
      .i_clk  (i_rd_clk),
      .i_rst_n(i_rd_rst_n),
      .i_d    (wr_gray_r),
      .o_q    (wr_gray_rsync)
  );

  // READ POINTER
  assign rd_req_nxt   = rd_req_r || !wr_up_sync;
  assign rd_up        = rd_req_r && wr_up_sync;
  assign wr_bin_rsync = gray_to_bin(wr_gray_rsync);
  assign o_rd_fill    = rd_up ? (wr_bin_rsync - rd_bin_r) : '0;
  assign o_rd_data    = mem_r[rd_bin_r[ADDR_W-1:0]];
  assign o_rd_up      = rd_up;

  always_comb begin
    rd_bin_nxt = rd_bin_r;
    if (!rd_up) begin
      rd_bin_nxt = '0;
    end else if (i_rd_pop) begin
      rd_bin_nxt = rd_bin_r + PTR_W'(1);
    end
    rd_gray_nxt = rd_bin_nxt ^ (rd_bin_nxt >> 1);
  end

  always_ff @(posedge i_rd_clk) begin
    if (!i_rd_rst_n) begin
      rd_req_r  <= 1'b0;
      rd_bin_r  <= '0;
      rd_gray_r <= '0;
    end else begin
      rd_req_r  <= rd_req_nxt;
      rd_bin_r  <= rd_bin_nxt;
      rd_gray_r <= rd_gray_nxt;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (DEPTH == (1 << ADDR_W))
    else $fatal(1, "DEPTH must be a power of two");
  end

  property p_no_write_when_full;
    @(posedge i_wr_clk) disable iff (!i_wr_rst_n) wr_up_r && i_wr_valid |-> !o_wr_full;
  endproperty
  a_no_write_when_full :
  assert property (p_no_write_when_full);

  property p_no_read_when_empty;
    @(posedge i_rd_clk) disable iff (!i_rd_rst_n) i_rd_pop |-> (o_rd_fill != '0);
  endproperty
  a_no_read_when_empty :
  assert property (p_no_read_when_empty);

  property p_fill_in_range;
    @(posedge i_rd_clk) disable iff (!i_rd_rst_n) 32'(o_rd_fill) <= DEPTH;
  endproperty
  a_fill_in_range :
  assert property (p_fill_in_range);

  property p_wr_reset_clears;
    @(posedge i_wr_clk) !i_wr_rst_n |=> (wr_gray_r == '0) && (wr_bin_r == '0);
  endproperty
  a_wr_reset_clears :
  assert property (p_wr_reset_clears);

  property p_rd_reset_clears;
    @(posedge i_rd_clk) !i_rd_rst_n |=> (rd_gray_r == '0) && (rd_bin_r == '0);
  endproperty
  a_rd_reset_clears :
  assert property (p_rd_reset_clears);

  property p_wr_gray_one_bit;
    @(posedge i_wr_clk) disable iff (!i_wr_rst_n) wr_up_r && $past(
        wr_up_r
    ) |-> $countones(
        wr_gray_r ^ $past(wr_gray_r)
    ) <= 1;
  endproperty
  a_wr_gray_one_bit :
  assert property (p_wr_gray_one_bit);

  property p_rd_gray_one_bit;
    @(posedge i_rd_clk) disable iff (!i_rd_rst_n) rd_up && $past(
        rd_up
    ) |-> $countones(
        rd_gray_r ^ $past(rd_gray_r)
    ) <= 1;
  endproperty
  a_rd_gray_one_bit :
  assert property (p_rd_gray_one_bit);
`endif

endmodule

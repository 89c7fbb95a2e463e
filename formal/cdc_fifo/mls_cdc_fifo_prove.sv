// Proof harness of the asynchronous FIFO: flags, gray steps, nothing lost or duplicated, order.
module mls_cdc_fifo_prove #(
    parameter  int unsigned WIDTH  = 2,
    parameter  int unsigned DEPTH  = 4,
    localparam int unsigned ADDR_W = $clog2(DEPTH),
    localparam int unsigned PTR_W  = ADDR_W + 1
) (
    input logic             i_wr_clk,
    input logic             i_wr_rst_n,
    input logic             i_wr_valid,
    input logic [WIDTH-1:0] i_wr_data,
    input logic             i_rd_clk,
    input logic             i_rd_rst_n,
    input logic             i_rd_pop,
    input logic             i_track      // picks the tracked write
);

  logic             wr_full;
  logic             wr_up;
  logic [WIDTH-1:0] rd_data;
  logic [PTR_W-1:0] rd_fill;
  logic             rd_up;

  mls_cdc_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .i_wr_clk  (i_wr_clk),
      .i_wr_rst_n(i_wr_rst_n),
      .i_wr_valid(i_wr_valid),
      .i_wr_data (i_wr_data),
      .o_wr_full (wr_full),
      .o_wr_up   (wr_up),
      .i_rd_clk  (i_rd_clk),
      .i_rd_rst_n(i_rd_rst_n),
      .i_rd_pop  (i_rd_pop),
      .o_rd_data (rd_data),
      .o_rd_fill (rd_fill),
      .o_rd_up   (rd_up)
  );

  // TRUE OCCUPANCY
  logic [PTR_W-1:0] wr_ptr;
  logic [PTR_W-1:0] rd_ptr;
  logic [PTR_W-1:0] occupancy;
  logic             push;
  logic             pop;

  assign wr_ptr    = u_dut.wr_bin_r;
  assign rd_ptr    = u_dut.rd_bin_r;
  assign occupancy = wr_ptr - rd_ptr;
  assign push      = i_wr_valid && wr_up && !wr_full;
  assign pop       = i_rd_pop && rd_up;

  // RESET HISTORY
  // The write side must tick in reset after the core reset has taken effect. Otherwise its
  // request synchronizer can carry the core's power-up value past the core reset, and the
  // read side can come up against a write pointer that is about to be cleared.
  // verilator lint_off PROCASSINIT
  logic wr_reset_seen_r = 1'b0;
  logic rd_reset_seen_r = 1'b0;
  logic wr_released_r = 1'b0;
  logic rd_released_r = 1'b0;
  // verilator lint_on PROCASSINIT
  logic running;

  always_ff @(posedge i_wr_clk) begin
    wr_reset_seen_r <= wr_reset_seen_r || (!i_wr_rst_n && rd_reset_seen_r);
    wr_released_r   <= wr_released_r || (wr_reset_seen_r && i_wr_rst_n);
  end

  always_ff @(posedge i_rd_clk) begin
    rd_reset_seen_r <= rd_reset_seen_r || !i_rd_rst_n;
    rd_released_r   <= rd_released_r || (rd_reset_seen_r && i_rd_rst_n);
  end

  // Both sides have left reset at one of their own edges
  assign running = wr_released_r && rd_released_r;

  // TRACKED ENTRY
  // The write side toggles its flag when it picks a write and keeps that write's pointer,
  // and the read side toggles its own flag once the entry is popped at that pointer. Each
  // flag is owned by one clock.
  logic             track_in_r;
  logic [PTR_W-1:0] track_ptr_r;
  logic [WIDTH-1:0] track_data_r;
  logic             track_out_r;
  logic             tracking;
  logic             track_leave;

  assign tracking    = track_in_r != track_out_r;
  assign track_leave = tracking && pop && (rd_ptr == track_ptr_r);

  always_ff @(posedge i_wr_clk) begin
    if (!i_wr_rst_n) begin
      track_in_r <= 1'b0;
    end else if (push && running && i_track && !tracking) begin
      track_in_r   <= !track_in_r;
      track_ptr_r  <= wr_ptr;
      track_data_r <= i_wr_data;
    end
  end

  always_ff @(posedge i_rd_clk) begin
    if (!i_rd_rst_n) begin
      track_out_r <= 1'b0;
    end else if (track_leave) begin
      track_out_r <= !track_out_r;
    end
  end

  // GRAY STEPS
  // A side that goes down clears its pointer in one step, which the other side ignores
  // because the up flag reaches it first. Steps are checked while a side stays up.
  logic             wr_up_prev_r;
  logic             rd_up_prev_r;
  logic [PTR_W-1:0] wr_gray_prev_r;
  logic [PTR_W-1:0] rd_gray_prev_r;
  logic [PTR_W-1:0] wr_gray_step;
  logic [PTR_W-1:0] rd_gray_step;

  always_ff @(posedge i_wr_clk) begin
    if (!i_wr_rst_n) begin
      wr_up_prev_r   <= 1'b0;
      wr_gray_prev_r <= '0;
    end else begin
      wr_up_prev_r   <= wr_up;
      wr_gray_prev_r <= u_dut.wr_gray_r;
    end
  end

  always_ff @(posedge i_rd_clk) begin
    if (!i_rd_rst_n) begin
      rd_up_prev_r   <= 1'b0;
      rd_gray_prev_r <= '0;
    end else begin
      rd_up_prev_r   <= rd_up;
      rd_gray_prev_r <= u_dut.rd_gray_r;
    end
  end

  assign wr_gray_step = u_dut.wr_gray_r ^ wr_gray_prev_r;
  assign rd_gray_step = u_dut.rd_gray_r ^ rd_gray_prev_r;

  // PROPERTIES
`ifdef FORMAL
  // Each side is held in reset until its own clock has ticked in it, then released for good
  always_comb begin
    m_wr_reset_first : assume (wr_reset_seen_r || !i_wr_rst_n);
    m_rd_reset_first : assume (rd_reset_seen_r || !i_rd_rst_n);
    m_wr_reset_once : assume (!wr_released_r || i_wr_rst_n);
    m_rd_reset_once : assume (!rd_released_r || i_rd_rst_n);
    m_pop_not_empty : assume (!i_rd_pop || rd_fill != '0);
  end

  always_comb begin
    if (running) begin
      a_no_overflow : assert (32'(occupancy) <= DEPTH);
      a_writer_pessimistic : assert (32'(occupancy) <= DEPTH - 32'(!wr_full) || !wr_up);
      a_reader_pessimistic : assert (rd_fill <= occupancy);
      a_wr_gray_one_bit : assert (!wr_up || !wr_up_prev_r || $countones(wr_gray_step) <= 1);
      a_rd_gray_one_bit : assert (!rd_up || !rd_up_prev_r || $countones(rd_gray_step) <= 1);
      a_tracked_inside : assert (!tracking || (track_ptr_r - rd_ptr) < occupancy);
      a_tracked_stored : assert (!tracking || u_dut.mem_r[track_ptr_r[ADDR_W-1:0]] == track_data_r);
      a_tracked_order : assert (!track_leave || rd_data == track_data_r);
    end
  end

  always_comb begin
    c_tracked_after_wrap : cover (running && track_leave && track_ptr_r[ADDR_W]);
    c_full : cover (running && wr_full && rd_fill == PTR_W'(DEPTH));
  end
`else
  a_no_overflow :
  assert property (@(posedge i_wr_clk) disable iff (!i_wr_rst_n) 32'(occupancy) <= DEPTH);
  a_no_write_when_full :
  assert property (@(posedge i_wr_clk) disable iff (!i_wr_rst_n) push |-> 32'(occupancy) < DEPTH);
  a_no_read_when_empty :
  assert property (@(posedge i_rd_clk) disable iff (!i_rd_rst_n) pop |-> occupancy != '0);
  a_writer_pessimistic :
  assert property (@(posedge i_wr_clk) disable iff (!i_wr_rst_n)
    wr_up && 32'(occupancy) == DEPTH |-> wr_full);
  a_reader_pessimistic :
  assert property (@(posedge i_rd_clk) disable iff (!i_rd_rst_n) rd_fill <= occupancy);
  a_wr_gray_one_bit :
  assert property (@(posedge i_wr_clk) disable iff (!i_wr_rst_n)
    wr_up && wr_up_prev_r |-> $countones(
      wr_gray_step
  ) <= 1);
  a_rd_gray_one_bit :
  assert property (@(posedge i_rd_clk) disable iff (!i_rd_rst_n)
    rd_up && rd_up_prev_r |-> $countones(
      rd_gray_step
  ) <= 1);
  a_tracked_inside :
  assert property (@(posedge i_rd_clk) disable iff (!i_rd_rst_n)
    tracking |-> (track_ptr_r - rd_ptr) < occupancy);
  a_tracked_stored :
  assert property (@(posedge i_rd_clk) disable iff (!i_rd_rst_n)
    tracking |-> u_dut.mem_r[track_ptr_r[ADDR_W-1:0]] == track_data_r);
  a_tracked_order :
  assert property (@(posedge i_rd_clk) disable iff (!i_rd_rst_n) track_leave |-> rd_data == track_data_r);
`endif

endmodule

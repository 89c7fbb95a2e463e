// Dump FIFO of one lane, a 1R1W RAM with the head held in the read register.
module mls_lane_fifo
  import mls_pkg::*;
(
    input  logic  i_clk,
    input  logic  i_rst_n,
    input  logic  i_push,
    input  dump_t i_dump,
    output logic  o_valid,
    input  logic  i_pop,
    output dump_t o_dump,
    output logic  o_full
);

  localparam int unsigned PTR_W = $clog2(FIFO_DEPTH);
  localparam int unsigned COUNT_W = PTR_W + 1;

  logic [  PTR_W-1:0] write_ptr_r;
  logic [  PTR_W-1:0] read_ptr_r;
  logic [COUNT_W-1:0] stored_r;  // written and not yet read out of the RAM
  logic               head_valid_r;
  logic               read;
  logic               head_free;

  // HEAD REFILL
  assign head_free = !head_valid_r || i_pop;
  assign read      = head_free && (stored_r != '0);
  assign o_valid   = head_valid_r;
  assign o_full    = stored_r == COUNT_W'(FIFO_DEPTH);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_ptr_r  <= '0;
      read_ptr_r   <= '0;
      stored_r     <= '0;
      head_valid_r <= 1'b0;
    end else begin
      if (i_push) begin
        write_ptr_r <= write_ptr_r + PTR_W'(1);
      end
      if (read) begin
        read_ptr_r <= read_ptr_r + PTR_W'(1);
      end
      stored_r <= stored_r + COUNT_W'(i_push) - COUNT_W'(read);
      if (head_free) begin
        head_valid_r <= read;
      end
    end
  end

  mls_ram_1r1w #(
      .WORDS(FIFO_DEPTH),
      .WIDTH($bits(dump_t))
  ) u_ram (
      .i_clk  (i_clk),
      .i_we   (i_push),
      .i_waddr(write_ptr_r),
      .i_wdata(i_dump),
      .i_re   (read),
      .i_raddr(read_ptr_r),
      .o_rdata(o_dump)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  property p_no_push_when_full;
    @(posedge i_clk) disable iff (!i_rst_n) o_full |-> !i_push;
  endproperty
  a_no_push_when_full :
  assert property (p_no_push_when_full);

  property p_pop_needs_valid;
    @(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_valid;
  endproperty
  a_pop_needs_valid :
  assert property (p_pop_needs_valid);

  property p_head_stable;
    @(posedge i_clk) disable iff (!i_rst_n) (o_valid && !i_pop) |=> (o_valid && $stable(
        o_dump
    ));
  endproperty
  a_head_stable :
  assert property (p_head_stable);
`endif

endmodule

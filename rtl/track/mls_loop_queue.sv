// Small register queue for commands and state loads of the loop engine.
module mls_loop_queue #(
    parameter  int unsigned DEPTH   = 4,
    parameter  type         ENTRY_T = logic,
    localparam int unsigned PTR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic   i_clk,
    input  logic   i_rst_n,
    input  logic   i_push,
    input  ENTRY_T i_entry,
    input  logic   i_pop,
    output logic   o_valid,
    output ENTRY_T o_entry,
    output logic   o_drop
);

  ENTRY_T             entry_r [DEPTH];
  logic   [PTR_W-1:0] head_r;
  logic   [PTR_W-1:0] tail_r;
  logic   [  PTR_W:0] count_r;
  logic               full;
  logic               accept;

  always_comb begin
    full    = (count_r == (PTR_W + 1)'(DEPTH));
    o_valid = (count_r != '0);
    accept  = i_push && (!full || i_pop);
    o_drop  = i_push && !accept;
    o_entry = entry_r[head_r];
  end

  // POINTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r  <= '0;
      tail_r  <= '0;
      count_r <= '0;
    end else begin
      if (accept) begin
        tail_r <= (tail_r == PTR_W'(DEPTH - 1)) ? '0 : tail_r + 1'b1;
      end
      if (i_pop) begin
        head_r <= (head_r == PTR_W'(DEPTH - 1)) ? '0 : head_r + 1'b1;
      end
      count_r <= count_r + (PTR_W + 1)'(accept) - (PTR_W + 1)'(i_pop);
    end
  end

  // STORAGE
  always_ff @(posedge i_clk) begin
    if (accept) begin
      entry_r[tail_r] <= i_entry;
    end
  end

`ifndef SYNTHESIS
  property p_pop_valid;
    @(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_valid;
  endproperty
  a_pop_valid :
  assert property (p_pop_valid);

  property p_count_bound;
    @(posedge i_clk) disable iff (!i_rst_n) count_r <= (PTR_W + 1)'(DEPTH);
  endproperty
  a_count_bound :
  assert property (p_count_bound);
`endif

endmodule

// AXI4-Lite slave that turns bus transfers into single register accesses.
module mls_regs_axil
  import mls_axi_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // AXI4-LITE SLAVE
    input  logic                   i_s_awvalid,
    output logic                   o_s_awready,
    input  logic [LITE_ADDR_W-1:0] i_s_awaddr,
    input  logic                   i_s_wvalid,
    output logic                   o_s_wready,
    input  logic [           31:0] i_s_wdata,
    input  logic [            3:0] i_s_wstrb,
    output logic                   o_s_bvalid,
    input  logic                   i_s_bready,
    output logic [            1:0] o_s_bresp,
    input  logic                   i_s_arvalid,
    output logic                   o_s_arready,
    input  logic [LITE_ADDR_W-1:0] i_s_araddr,
    output logic                   o_s_rvalid,
    input  logic                   i_s_rready,
    output logic [           31:0] o_s_rdata,
    output logic [            1:0] o_s_rresp,

    // REGISTER ACCESS
    output logic                   o_acc_valid,  // one-cycle start
    output logic                   o_acc_write,
    output logic [LITE_ADDR_W-1:0] o_acc_addr,
    output logic [           31:0] o_acc_wdata,
    output logic [            3:0] o_acc_wstrb,
    input  logic                   i_acc_done,
    input  logic                   i_acc_error,
    input  logic [           31:0] i_acc_rdata
);

  // CAPTURED REQUESTS
  logic                   aw_full_r;
  logic                   aw_full_nxt;
  logic [LITE_ADDR_W-1:0] aw_addr_r;
  logic                   w_full_r;
  logic                   w_full_nxt;
  logic [           31:0] w_data_r;
  logic [            3:0] w_strb_r;
  logic                   ar_full_r;
  logic                   ar_full_nxt;
  logic [LITE_ADDR_W-1:0] ar_addr_r;
  logic                   aw_ready_r;
  logic                   w_ready_r;
  logic                   ar_ready_r;

  // ACCESS IN PROGRESS
  logic                   busy_r;
  logic                   busy_nxt;
  logic                   busy_write_r;
  logic                   last_write_r;  // alternates reads and writes when both wait
  logic                   last_write_nxt;

  // RESPONSES
  logic                   bvalid_r;
  logic                   bvalid_nxt;
  logic [            1:0] bresp_r;
  logic                   rvalid_r;
  logic                   rvalid_nxt;
  logic [            1:0] rresp_r;
  logic [           31:0] rdata_r;

  logic                   aw_take;
  logic                   w_take;
  logic                   ar_take;
  logic                   write_ready;
  logic                   read_ready;
  logic                   start_write;
  logic                   start_read;

  // HANDSHAKES
  // The ready outputs are registered copies of the empty captures, so they stay low through
  // reset and rise in the first cycle after it.
  assign o_s_awready = aw_ready_r;
  assign o_s_wready = w_ready_r;
  assign o_s_arready = ar_ready_r;
  assign o_s_bvalid = bvalid_r;
  assign o_s_bresp = bresp_r;
  assign o_s_rvalid = rvalid_r;
  assign o_s_rresp = rresp_r;
  assign o_s_rdata = rdata_r;

  assign aw_take = i_s_awvalid && o_s_awready;
  assign w_take = i_s_wvalid && o_s_wready;
  assign ar_take = i_s_arvalid && o_s_arready;

  // ACCESS SCHEDULE
  assign write_ready = aw_full_r && w_full_r && !bvalid_r;
  assign read_ready = ar_full_r && !rvalid_r;
  assign start_write = !busy_r && write_ready && (!read_ready || !last_write_r);
  assign start_read = !busy_r && read_ready && !start_write;

  assign o_acc_valid = start_write || start_read;
  assign o_acc_write = start_write;
  assign o_acc_addr = start_write ? aw_addr_r : ar_addr_r;
  assign o_acc_wdata = w_data_r;
  assign o_acc_wstrb = w_strb_r;

  always_comb begin
    aw_full_nxt    = aw_full_r;
    w_full_nxt     = w_full_r;
    ar_full_nxt    = ar_full_r;
    busy_nxt       = busy_r;
    last_write_nxt = last_write_r;
    bvalid_nxt     = bvalid_r;
    rvalid_nxt     = rvalid_r;

    if (aw_take) begin
      aw_full_nxt = 1'b1;
    end
    if (w_take) begin
      w_full_nxt = 1'b1;
    end
    if (ar_take) begin
      ar_full_nxt = 1'b1;
    end

    if (o_acc_valid) begin
      busy_nxt       = 1'b1;
      last_write_nxt = start_write;
    end

    if (busy_r && i_acc_done) begin
      busy_nxt = 1'b0;
      if (busy_write_r) begin
        bvalid_nxt = 1'b1;
      end else begin
        rvalid_nxt = 1'b1;
      end
    end

    if (bvalid_r && i_s_bready) begin
      bvalid_nxt  = 1'b0;
      aw_full_nxt = 1'b0;
      w_full_nxt  = 1'b0;
    end
    if (rvalid_r && i_s_rready) begin
      rvalid_nxt  = 1'b0;
      ar_full_nxt = 1'b0;
    end
  end

  // CONTROL STATE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_full_r    <= 1'b0;
      w_full_r     <= 1'b0;
      ar_full_r    <= 1'b0;
      aw_ready_r   <= 1'b0;
      w_ready_r    <= 1'b0;
      ar_ready_r   <= 1'b0;
      busy_r       <= 1'b0;
      busy_write_r <= 1'b0;
      last_write_r <= 1'b0;
      bvalid_r     <= 1'b0;
      rvalid_r     <= 1'b0;
      bresp_r      <= RESP_OKAY;
      rresp_r      <= RESP_OKAY;
      rdata_r      <= '0;
    end else begin
      aw_full_r    <= aw_full_nxt;
      w_full_r     <= w_full_nxt;
      ar_full_r    <= ar_full_nxt;
      aw_ready_r   <= !aw_full_nxt;
      w_ready_r    <= !w_full_nxt;
      ar_ready_r   <= !ar_full_nxt;
      busy_r       <= busy_nxt;
      last_write_r <= last_write_nxt;
      bvalid_r     <= bvalid_nxt;
      rvalid_r     <= rvalid_nxt;
      if (o_acc_valid) begin
        busy_write_r <= start_write;
      end
      if (busy_r && i_acc_done) begin
        if (busy_write_r) begin
          bresp_r <= i_acc_error ? RESP_SLVERR : RESP_OKAY;
        end else begin
          rresp_r <= i_acc_error ? RESP_SLVERR : RESP_OKAY;
          rdata_r <= i_acc_error ? '0 : i_acc_rdata;
        end
      end
    end
  end

  // CAPTURED DATA
  always_ff @(posedge i_clk) begin
    if (aw_take) begin
      aw_addr_r <= i_s_awaddr;
    end
    if (w_take) begin
      w_data_r <= i_s_wdata;
      w_strb_r <= i_s_wstrb;
    end
    if (ar_take) begin
      ar_addr_r <= i_s_araddr;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // The flag starts low so the first clock edge checks nothing.
  // verilator lint_off PROCASSINIT
  logic in_reset_r = 1'b0;
  // verilator lint_on PROCASSINIT
  always_ff @(posedge i_clk) in_reset_r <= !i_rst_n;
  a_quiet_in_reset :
  assert property (@(posedge i_clk) in_reset_r |->
    !o_s_awready && !o_s_wready && !o_s_arready && !o_s_bvalid && !o_s_rvalid);
  // The readies leave reset one edge late, so the first edge after reset is not checked.
  a_ready_matches_capture :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !in_reset_r |-> (o_s_awready == !aw_full_r) && (o_s_wready == !w_full_r)
      && (o_s_arready == !ar_full_r));
  a_bvalid_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    bvalid_r && !i_s_bready |=> bvalid_r && $stable(
      bresp_r
  ));
  a_rvalid_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rvalid_r && !i_s_rready |=> rvalid_r && $stable(
      rdata_r
  ) && $stable(
      rresp_r
  ));
  a_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_acc_valid |-> !busy_r);
  a_done_when_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_acc_done |-> busy_r);
`endif

endmodule

// Proof harness of the AXI4-Lite slave: every accepted request is answered within a bound.
module mls_regs_axil_prove
  import mls_axi_pkg::*;
#(
    parameter int unsigned ACCESS_LIMIT = 4,  // cycles the register block takes at most
    localparam int unsigned RESPONSE_BOUND = 2 * ACCESS_LIMIT + 2,
    localparam int unsigned WAIT_W = $clog2(RESPONSE_BOUND + 2)
) (
    input logic i_clk,
    input logic i_rst_n,

    // FREE INPUTS
    input logic                   i_awvalid,
    input logic [LITE_ADDR_W-1:0] i_awaddr,
    input logic                   i_wvalid,
    input logic [           31:0] i_wdata,
    input logic [            3:0] i_wstrb,
    input logic                   i_arvalid,
    input logic [LITE_ADDR_W-1:0] i_araddr,
    input logic                   i_acc_done,
    input logic                   i_acc_error,
    input logic [           31:0] i_acc_rdata
);

  logic                   awready;
  logic                   wready;
  logic                   bvalid;
  logic [            1:0] bresp;
  logic                   arready;
  logic                   rvalid;
  logic [           31:0] rdata;
  logic [            1:0] rresp;
  logic                   acc_valid;
  logic                   acc_write;
  logic [LITE_ADDR_W-1:0] acc_addr;
  logic [           31:0] acc_wdata;
  logic [            3:0] acc_wstrb;
  logic                   unused_outputs;

  // The master is always ready for responses
  mls_regs_axil u_dut (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_s_awvalid(i_awvalid),
      .o_s_awready(awready),
      .i_s_awaddr (i_awaddr),
      .i_s_wvalid (i_wvalid),
      .o_s_wready (wready),
      .i_s_wdata  (i_wdata),
      .i_s_wstrb  (i_wstrb),
      .o_s_bvalid (bvalid),
      .i_s_bready (1'b1),
      .o_s_bresp  (bresp),
      .i_s_arvalid(i_arvalid),
      .o_s_arready(arready),
      .i_s_araddr (i_araddr),
      .o_s_rvalid (rvalid),
      .i_s_rready (1'b1),
      .o_s_rdata  (rdata),
      .o_s_rresp  (rresp),
      .o_acc_valid(acc_valid),
      .o_acc_write(acc_write),
      .o_acc_addr (acc_addr),
      .o_acc_wdata(acc_wdata),
      .o_acc_wstrb(acc_wstrb),
      .i_acc_done (i_acc_done),
      .i_acc_error(i_acc_error),
      .i_acc_rdata(i_acc_rdata)
  );

  assign unused_outputs = ^{bresp, rdata, rresp, acc_write, acc_addr, acc_wdata, acc_wstrb};

  // REGISTER BLOCK MODEL
  logic              access_open_r;
  logic [WAIT_W-1:0] access_age_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      access_open_r <= 1'b0;
      access_age_r  <= '0;
    end else if (acc_valid) begin
      access_open_r <= 1'b1;
      access_age_r  <= WAIT_W'(1);
    end else if (i_acc_done) begin
      access_open_r <= 1'b0;
      access_age_r  <= '0;
    end else if (access_open_r) begin
      access_age_r <= access_age_r + 1'b1;
    end
  end

  // ACCEPTED REQUESTS
  logic              aw_held_r;
  logic              w_held_r;
  logic              ar_held_r;
  logic [WAIT_W-1:0] write_wait_r;
  logic [WAIT_W-1:0] read_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_held_r    <= 1'b0;
      w_held_r     <= 1'b0;
      ar_held_r    <= 1'b0;
      write_wait_r <= '0;
      read_wait_r  <= '0;
    end else begin
      if (bvalid) begin
        aw_held_r <= 1'b0;
        w_held_r  <= 1'b0;
      end else begin
        aw_held_r <= aw_held_r || (i_awvalid && awready);
        w_held_r  <= w_held_r || (i_wvalid && wready);
      end
      if (rvalid) begin
        ar_held_r <= 1'b0;
      end else begin
        ar_held_r <= ar_held_r || (i_arvalid && arready);
      end

      if (aw_held_r && w_held_r && !bvalid) begin
        write_wait_r <= write_wait_r + 1'b1;
      end else begin
        write_wait_r <= '0;
      end
      if (ar_held_r && !rvalid) begin
        read_wait_r <= read_wait_r + 1'b1;
      end else begin
        read_wait_r <= '0;
      end
    end
  end

  // PROPERTIES
`ifdef FORMAL
  // verilator lint_off PROCASSINIT
  logic started_r = 1'b0;
  // verilator lint_on PROCASSINIT

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  m_reset_first :
  assume property (@(posedge i_clk) started_r || !i_rst_n);
  m_done_when_open :
  assume property (@(posedge i_clk) !i_rst_n || !i_acc_done || access_open_r);
  m_done_in_time :
  assume property (@(posedge i_clk) !i_rst_n || !access_open_r || access_age_r < WAIT_W'(ACCESS_LIMIT) || i_acc_done);

  a_write_answered :
  assert property (@(posedge i_clk) !started_r || !i_rst_n || write_wait_r <= WAIT_W'(RESPONSE_BOUND));
  a_read_answered :
  assert property (@(posedge i_clk) !started_r || !i_rst_n || read_wait_r <= WAIT_W'(RESPONSE_BOUND));
  a_one_access :
  assert property (@(posedge i_clk) !started_r || !i_rst_n || !acc_valid || !access_open_r);

  // Induction strengthening
  a_aw_held :
  assert property (@(posedge i_clk) !started_r || !i_rst_n || aw_held_r == u_dut.aw_full_r);
  a_w_held :
  assert property (@(posedge i_clk) !started_r || !i_rst_n || w_held_r == u_dut.w_full_r);
  a_ar_held :
  assert property (@(posedge i_clk) !started_r || !i_rst_n || ar_held_r == u_dut.ar_full_r);
  a_busy_open :
  assert property (@(posedge i_clk) !started_r || !i_rst_n || u_dut.busy_r == access_open_r);
  a_ready_from_capture :
  assert property (@(posedge i_clk) !started_r || !i_rst_n || !$past(
      i_rst_n
  ) || (awready == !u_dut.aw_full_r && wready == !u_dut.w_full_r && arready == !u_dut.ar_full_r));
  a_ready_low_after_reset :
  assert property (@(posedge i_clk) !started_r || !i_rst_n || $past(
      i_rst_n
  ) || (!awready && !wready && !arready));

  // The bound is tight for reads
  c_read_waits_bound :
  cover property (@(posedge i_clk) started_r && i_rst_n && read_wait_r == WAIT_W'(RESPONSE_BOUND));
  c_write_waits :
  cover property (@(posedge i_clk) started_r && i_rst_n && write_wait_r == WAIT_W'(RESPONSE_BOUND - 1));
`else
  a_write_answered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    aw_held_r && w_held_r && !bvalid |-> ##[1:RESPONSE_BOUND] bvalid);
  a_read_answered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ar_held_r && !rvalid |-> ##[1:RESPONSE_BOUND] rvalid);
  a_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) acc_valid |-> !access_open_r);
  a_aw_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) aw_held_r == u_dut.aw_full_r);
  a_w_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_held_r == u_dut.w_full_r);
  a_ar_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ar_held_r == u_dut.ar_full_r);
  a_busy_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) u_dut.busy_r == access_open_r);
  a_ready_from_capture :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> awready == !u_dut.aw_full_r && wready == !u_dut.w_full_r && arready == !u_dut.ar_full_r);
  a_ready_low_after_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(
      i_rst_n
  ) |-> !awready && !wready && !arready);
`endif

endmodule

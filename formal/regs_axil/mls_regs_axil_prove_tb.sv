// Random legal traffic for the AXI4-Lite slave harness, so the simulator checks its properties.
module mls_regs_axil_prove_tb;

  import mls_axi_pkg::*;

  localparam int unsigned CYCLES = 20000;
  localparam int unsigned ACCESS_LIMIT = 4;

  logic                          clk;
  logic                          rst_n;
  logic                          awvalid;
  logic        [LITE_ADDR_W-1:0] awaddr;
  logic                          wvalid;
  logic        [           31:0] wdata;
  logic        [            3:0] wstrb;
  logic                          arvalid;
  logic        [LITE_ADDR_W-1:0] araddr;
  logic                          acc_done;
  logic                          acc_error;
  logic        [           31:0] acc_rdata;
  int unsigned                   writes;
  int unsigned                   reads;

  mls_regs_axil_prove #(
      .ACCESS_LIMIT(ACCESS_LIMIT)
  ) u_prove (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_awvalid  (awvalid),
      .i_awaddr   (awaddr),
      .i_wvalid   (wvalid),
      .i_wdata    (wdata),
      .i_wstrb    (wstrb),
      .i_arvalid  (arvalid),
      .i_araddr   (araddr),
      .i_acc_done (acc_done),
      .i_acc_error(acc_error),
      .i_acc_rdata(acc_rdata)
  );

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // STIMULUS
  // The register block answers at a random age up to the limit
  initial begin
    rst_n     = 1'b0;
    awvalid   = 1'b0;
    awaddr    = '0;
    wvalid    = 1'b0;
    wdata     = '0;
    wstrb     = '0;
    arvalid   = 1'b0;
    araddr    = '0;
    acc_done  = 1'b0;
    acc_error = 1'b0;
    acc_rdata = '0;
    writes    = 0;
    reads     = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      awvalid = ($urandom_range(99) < 50);
      awaddr = LITE_ADDR_W'($urandom);
      wvalid = ($urandom_range(99) < 50);
      wdata = $urandom;
      wstrb = 4'($urandom);
      arvalid = ($urandom_range(99) < 50);
      araddr = LITE_ADDR_W'($urandom);
      acc_error = ($urandom_range(9) == 0);
      acc_rdata = $urandom;
      acc_done  = u_prove.access_open_r &&
          ((32'(u_prove.access_age_r) >= ACCESS_LIMIT) || ($urandom_range(99) < 30));
      @(posedge clk);
      if (u_prove.bvalid) begin
        writes++;
      end
      if (u_prove.rvalid) begin
        reads++;
      end
      @(negedge clk);
    end

    if (writes == 0 || reads == 0) begin
      $error("traffic too thin: %0d writes, %0d reads answered", writes, reads);
    end
    $display("AXI4-Lite slave: %0d writes and %0d reads answered", writes, reads);
    $finish;
  end

endmodule

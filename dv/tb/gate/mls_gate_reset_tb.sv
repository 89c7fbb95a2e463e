// Reset of the synthesized block from unknown state, with every control output checked.
module mls_gate_reset_tb;
  import mls_axi_pkg::*;

  localparam int unsigned SAMPLE_WIDTH = 4;
  localparam int unsigned RESET_CYCLES = 100;
  localparam int unsigned RUN_CYCLES = 64;

  // CLOCKS AND RESETS
  logic clk = 1'b0;
  logic l1_clk = 1'b0;
  logic l2_clk = 1'b0;
  logic rst_n = 1'b0;
  logic l1_rst_n = 1'b0;
  logic l2_rst_n = 1'b0;

  always #1388.5 clk = !clk;
  always #30547.5 l1_clk = !l1_clk;
  always #30547.5 l2_clk = !l2_clk;

  // OUTPUTS
  logic                   s_awready;
  logic                   s_wready;
  logic                   s_bvalid;
  logic [1:0]             s_bresp;
  logic                   s_arready;
  logic                   s_rvalid;
  logic [31:0]            s_rdata;
  logic [1:0]             s_rresp;
  logic                   m_awvalid;
  logic [ID_W-1:0]        m_awid;
  logic [ADDR_W-1:0]      m_awaddr;
  logic [7:0]             m_awlen;
  logic [2:0]             m_awsize;
  logic [1:0]             m_awburst;
  logic [3:0]             m_awcache;
  logic [2:0]             m_awprot;
  logic                   m_wvalid;
  logic [DATA_W-1:0]      m_wdata;
  logic [DATA_W/8-1:0]    m_wstrb;
  logic                   m_wlast;
  logic                   m_bready;
  logic                   m_arvalid;
  logic [ID_W-1:0]        m_arid;
  logic [ADDR_W-1:0]      m_araddr;
  logic [7:0]             m_arlen;
  logic [2:0]             m_arsize;
  logic [1:0]             m_arburst;
  logic [3:0]             m_arcache;
  logic [2:0]             m_arprot;
  logic                   m_rready;
  logic                   irq;

  // The host and the memory stay idle, so every input but the resets is a known zero.
  mls_gnss u_dut (
    .i_clk        (clk),
    .i_rst_n      (rst_n),
    .i_l1_clk     (l1_clk),
    .i_l1_rst_n   (l1_rst_n),
    .i_l2_clk     (l2_clk),
    .i_l2_rst_n   (l2_rst_n),
    .i_l1_valid   (1'b0),
    .i_l1_i       ('0),
    .i_l1_q       ('0),
    .i_l2_valid   (1'b0),
    .i_l2_i       ('0),
    .i_l2_q       ('0),
    .i_s_awvalid  (1'b0),
    .o_s_awready  (s_awready),
    .i_s_awaddr   ('0),
    .i_s_awprot   ('0),
    .i_s_wvalid   (1'b0),
    .o_s_wready   (s_wready),
    .i_s_wdata    ('0),
    .i_s_wstrb    ('0),
    .o_s_bvalid   (s_bvalid),
    .i_s_bready   (1'b0),
    .o_s_bresp    (s_bresp),
    .i_s_arvalid  (1'b0),
    .o_s_arready  (s_arready),
    .i_s_araddr   ('0),
    .i_s_arprot   ('0),
    .o_s_rvalid   (s_rvalid),
    .i_s_rready   (1'b0),
    .o_s_rdata    (s_rdata),
    .o_s_rresp    (s_rresp),
    .o_m_awvalid  (m_awvalid),
    .i_m_awready  (1'b0),
    .o_m_awid     (m_awid),
    .o_m_awaddr   (m_awaddr),
    .o_m_awlen    (m_awlen),
    .o_m_awsize   (m_awsize),
    .o_m_awburst  (m_awburst),
    .o_m_awcache  (m_awcache),
    .o_m_awprot   (m_awprot),
    .o_m_wvalid   (m_wvalid),
    .i_m_wready   (1'b0),
    .o_m_wdata    (m_wdata),
    .o_m_wstrb    (m_wstrb),
    .o_m_wlast    (m_wlast),
    .i_m_bvalid   (1'b0),
    .o_m_bready   (m_bready),
    .i_m_bid      ('0),
    .i_m_bresp    ('0),
    .o_m_arvalid  (m_arvalid),
    .i_m_arready  (1'b0),
    .o_m_arid     (m_arid),
    .o_m_araddr   (m_araddr),
    .o_m_arlen    (m_arlen),
    .o_m_arsize   (m_arsize),
    .o_m_arburst  (m_arburst),
    .o_m_arcache  (m_arcache),
    .o_m_arprot   (m_arprot),
    .i_m_rvalid   (1'b0),
    .o_m_rready   (m_rready),
    .i_m_rid      ('0),
    .i_m_rdata    ('0),
    .i_m_rresp    ('0),
    .i_m_rlast    (1'b0),
    .o_irq        (irq)
  );

  // CONTROL OUTPUTS
  localparam int unsigned CONTROLS = 14;

  logic [CONTROLS-1:0][1:0] control;
  string                    control_name[CONTROLS] = '{
    "o_s_awready", "o_s_wready", "o_s_bvalid", "o_s_bresp", "o_s_arready", "o_s_rvalid", "o_s_rresp",
    "o_m_awvalid", "o_m_wvalid", "o_m_wlast", "o_m_bready", "o_m_arvalid", "o_m_rready", "o_irq"
  };

  assign control = {
    {1'b0, s_awready}, {1'b0, s_wready}, {1'b0, s_bvalid}, s_bresp, {1'b0, s_arready},
    {1'b0, s_rvalid}, s_rresp, {1'b0, m_awvalid}, {1'b0, m_wvalid}, {1'b0, m_wlast},
    {1'b0, m_bready}, {1'b0, m_arvalid}, {1'b0, m_rready}, {1'b0, irq}
  };

  int unsigned edges = 0;
  int unsigned unknown = 0;
  int unsigned checked = 0;

  // The outputs are registered and cleared by the synchronous reset, so they
  // must be known from the second core edge in reset on.
  always @(negedge clk) begin
    if (edges >= 2) begin
      checked++;
      if ($isunknown(control)) begin
        unknown++;
        for (int unsigned index = 0; index < CONTROLS; index++) begin
          if ($isunknown(control[CONTROLS-1-index])) begin
            $error("%s unknown after core edge %0d (reset %b)", control_name[index], edges, rst_n);
          end
        end
      end
    end
  end

  always @(posedge clk) edges++;

  initial begin
    repeat (RESET_CYCLES) @(posedge clk);
    #100;
    rst_n = 1'b1;
    l1_rst_n = 1'b1;
    l2_rst_n = 1'b1;
    repeat (RUN_CYCLES) @(posedge clk);
    @(negedge clk);
    #1;
    if (checked == 0) begin
      $error("no cycle was checked");
    end
    if (unknown == 0 && checked > 0) begin
      $display("PASS gate reset: %0d cycles checked, control outputs known", checked);
    end else begin
      $display("FAIL gate reset: %0d of %0d cycles with unknown control outputs", unknown, checked);
    end
    $finish;
  end
endmodule

// AXI4 and AXI4-Lite channel types of the host interfaces.
package mls_axi_pkg;

  localparam int unsigned ID_W = 4;
  localparam int unsigned ADDR_W = 40;
  localparam int unsigned DATA_W = 64;
  localparam int unsigned LITE_ADDR_W = 16;
  localparam int unsigned MAX_BURST = 16;
  localparam int unsigned MAX_WRITES = 4;
  localparam int unsigned MAX_READS = 2;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_EXOKAY = 2'b01;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [2:0] SIZE_8B = 3'd3;

endpackage

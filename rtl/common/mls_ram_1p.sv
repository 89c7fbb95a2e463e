// One-port RAM wrapper with a registered read, mapped onto SRAM macros above 4,096 bits.
module mls_ram_1p #(
  parameter int unsigned WORDS = 256,
  parameter int unsigned WIDTH = 32,
  localparam int unsigned ADDR_W = (WORDS > 1) ? $clog2(WORDS) : 1
) (
  input  logic              i_clk,
  input  logic              i_en,
  input  logic              i_we,
  input  logic [ADDR_W-1:0] i_addr,
  input  logic [WIDTH-1:0]  i_wdata,
  output logic [WIDTH-1:0]  o_rdata
);

  // MACRO CHOICE
  localparam int unsigned BITS = WORDS * WIDTH;
  localparam int unsigned SHAPE = (BITS <= 4096) ? 0 :
                                  (WORDS > 256) ? 1 :
                                  (WIDTH <= 64) ? 2 :
                                  (WORDS > 64) ? 3 : 4;
  localparam int unsigned MACRO_WORDS = (SHAPE == 1) ? 2048 : (SHAPE == 4) ? 64 : 256;
  localparam int unsigned MACRO_WIDTH = (SHAPE == 1) ? 39 : (SHAPE == 2) ? 32 : 256;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_WORDS);
  localparam int unsigned ROWS = (WORDS + MACRO_WORDS - 1) / MACRO_WORDS;
  localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  if (SHAPE == 0) begin : g_flops
    logic [WIDTH-1:0] mem_r [WORDS];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        if (i_we) begin
          mem_r[i_addr] <= i_wdata;
        end else begin
          rdata_r <= mem_r[i_addr];
        end
      end
    end

    assign o_rdata = rdata_r;
  end else begin : g_macros
    logic [COLUMNS*MACRO_WIDTH-1:0] wide_wdata;
    logic [COLUMNS*MACRO_WIDTH-1:0] row_rdata [2**ROW_W];
    logic [ROW_W-1:0]               row_sel;
    logic [ROW_W-1:0]               row_sel_r;
    logic [MACRO_ADDR_W-1:0]        macro_addr;

    assign wide_wdata = {{(COLUMNS * MACRO_WIDTH - WIDTH) {1'b0}}, i_wdata};

    // ROW DECODE
    if (ROWS > 1) begin : g_rows
      assign row_sel    = ROW_W'(i_addr >> MACRO_ADDR_W);
      assign macro_addr = MACRO_ADDR_W'(i_addr);
    end else begin : g_one_row
      assign row_sel    = '0;
      assign macro_addr = MACRO_ADDR_W'(i_addr);
    end

    always_ff @(posedge i_clk) begin
      if (i_en && !i_we) begin
        row_sel_r <= row_sel;
      end
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_en;
      assign row_en = i_en && (row_sel == ROW_W'(row));

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        localparam int unsigned LSB = column * MACRO_WIDTH;

        if (SHAPE == 1) begin : g_2048x39
          fakeram7_2048x39 u_macro (
            .clk    (i_clk),
            .ce_in  (row_en),
            .we_in  (i_we),
            .addr_in(macro_addr),
            .wd_in  (wide_wdata[LSB+:MACRO_WIDTH]),
            .rd_out (row_rdata[row][LSB+:MACRO_WIDTH])
          );
        end else if (SHAPE == 2) begin : g_256x32
          fakeram7_256x32 u_macro (
            .clk    (i_clk),
            .ce_in  (row_en),
            .we_in  (i_we),
            .addr_in(macro_addr),
            .wd_in  (wide_wdata[LSB+:MACRO_WIDTH]),
            .rd_out (row_rdata[row][LSB+:MACRO_WIDTH])
          );
        end else if (SHAPE == 3) begin : g_256x256
          fakeram7_256x256 u_macro (
            .clk    (i_clk),
            .ce_in  (row_en),
            .we_in  (i_we),
            .addr_in(macro_addr),
            .wd_in  (wide_wdata[LSB+:MACRO_WIDTH]),
            .rd_out (row_rdata[row][LSB+:MACRO_WIDTH])
          );
        end else begin : g_64x256
          fakeram7_64x256 u_macro (
            .clk    (i_clk),
            .ce_in  (row_en),
            .we_in  (i_we),
            .addr_in(macro_addr),
            .wd_in  (wide_wdata[LSB+:MACRO_WIDTH]),
            .rd_out (row_rdata[row][LSB+:MACRO_WIDTH])
          );
        end
      end
    end

    // Spare rows of a non-power-of-two depth read zero
    for (genvar row = ROWS; row < 2 ** ROW_W; row++) begin : g_spare
      assign row_rdata[row] = '0;
    end

    assign o_rdata = WIDTH'(row_rdata[row_sel_r]);

    logic unused_high_bits;
    assign unused_high_bits = ^wide_wdata;
  end

`ifndef SYNTHESIS
  property p_addr_in_range;
    @(posedge i_clk) i_en |-> (32'(i_addr) < WORDS);
  endproperty
  a_addr_in_range : assert property (p_addr_in_range);
`endif

endmodule

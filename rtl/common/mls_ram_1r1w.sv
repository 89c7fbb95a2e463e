// Two-port RAM wrapper with one write and one registered read per cycle, mapped onto register-file macros above 4,096 bits.
module mls_ram_1r1w #(
  parameter int unsigned WORDS = 16,
  parameter int unsigned WIDTH = 32,
  localparam int unsigned ADDR_W = (WORDS > 1) ? $clog2(WORDS) : 1
) (
  input  logic              i_clk,
  input  logic              i_we,
  input  logic [ADDR_W-1:0] i_waddr,
  input  logic [WIDTH-1:0]  i_wdata,
  input  logic              i_re,
  input  logic [ADDR_W-1:0] i_raddr,
  output logic [WIDTH-1:0]  o_rdata
);

  // MACRO CHOICE
  localparam int unsigned BITS = WORDS * WIDTH;
  localparam int unsigned SHAPE = (BITS <= 4096) ? 0 :
                                  (WORDS <= 32) ? 1 :
                                  (WORDS <= 64) ? 2 : 3;
  localparam int unsigned MACRO_WORDS = (SHAPE == 1) ? 32 : (SHAPE == 2) ? 64 : 128;
  localparam int unsigned MACRO_WIDTH = (SHAPE == 1) ? 46 : 64;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_WORDS);
  localparam int unsigned ROWS = (WORDS + MACRO_WORDS - 1) / MACRO_WORDS;
  localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  if (SHAPE == 0) begin : g_flops
    logic [WIDTH-1:0] mem_r [WORDS];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_we) begin
        mem_r[i_waddr] <= i_wdata;
      end
    end

    // A read of the address being written returns the old word
    always_ff @(posedge i_clk) begin
      if (i_re) begin
        rdata_r <= mem_r[i_raddr];
      end
    end

    assign o_rdata = rdata_r;
  end else begin : g_macros
    logic [COLUMNS*MACRO_WIDTH-1:0] wide_wdata;
    logic [COLUMNS*MACRO_WIDTH-1:0] row_rdata [2**ROW_W];
    logic [ROW_W-1:0]               wrow;
    logic [ROW_W-1:0]               rrow;
    logic [ROW_W-1:0]               rrow_r;
    logic [MACRO_ADDR_W-1:0]        macro_waddr;
    logic [MACRO_ADDR_W-1:0]        macro_raddr;

    assign wide_wdata  = {{(COLUMNS * MACRO_WIDTH - WIDTH) {1'b0}}, i_wdata};
    assign macro_waddr = MACRO_ADDR_W'(i_waddr);
    assign macro_raddr = MACRO_ADDR_W'(i_raddr);

    // ROW DECODE
    if (ROWS > 1) begin : g_rows
      assign wrow = ROW_W'(i_waddr >> MACRO_ADDR_W);
      assign rrow = ROW_W'(i_raddr >> MACRO_ADDR_W);
    end else begin : g_one_row
      assign wrow = '0;
      assign rrow = '0;
    end

    always_ff @(posedge i_clk) begin
      if (i_re) begin
        rrow_r <= rrow;
      end
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_we;
      logic row_re;
      assign row_we = i_we && (wrow == ROW_W'(row));
      assign row_re = i_re && (rrow == ROW_W'(row));

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        localparam int unsigned LSB = column * MACRO_WIDTH;

        if (SHAPE == 1) begin : g_32x46
          fakeregfile_32x46 u_macro (
            .wclk     (i_clk),
            .wen_in   (row_we),
            .waddr_in (macro_waddr),
            .wdata_in (wide_wdata[LSB+:MACRO_WIDTH]),
            .wmask_in ({MACRO_WIDTH{1'b1}}),
            .rclk     (i_clk),
            .ren_in   (row_re),
            .raddr_in (macro_raddr),
            .rdata_out(row_rdata[row][LSB+:MACRO_WIDTH])
          );
        end else if (SHAPE == 2) begin : g_64x64
          fakeregfile_64x64 u_macro (
            .wclk     (i_clk),
            .wen_in   (row_we),
            .waddr_in (macro_waddr),
            .wdata_in (wide_wdata[LSB+:MACRO_WIDTH]),
            .wmask_in ({MACRO_WIDTH{1'b1}}),
            .rclk     (i_clk),
            .ren_in   (row_re),
            .raddr_in (macro_raddr),
            .rdata_out(row_rdata[row][LSB+:MACRO_WIDTH])
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_macro (
            .wclk     (i_clk),
            .wen_in   (row_we),
            .waddr_in (macro_waddr),
            .wdata_in (wide_wdata[LSB+:MACRO_WIDTH]),
            .wmask_in ({MACRO_WIDTH{1'b1}}),
            .rclk     (i_clk),
            .ren_in   (row_re),
            .raddr_in (macro_raddr),
            .rdata_out(row_rdata[row][LSB+:MACRO_WIDTH])
          );
        end
      end
    end

    // Spare rows of a non-power-of-two depth read zero
    for (genvar row = ROWS; row < 2 ** ROW_W; row++) begin : g_spare
      assign row_rdata[row] = '0;
    end

    assign o_rdata = WIDTH'(row_rdata[rrow_r]);

    logic unused_high_bits;
    assign unused_high_bits = ^wide_wdata;
  end

`ifndef SYNTHESIS
  property p_waddr_in_range;
    @(posedge i_clk) i_we |-> (32'(i_waddr) < WORDS);
  endproperty
  a_waddr_in_range : assert property (p_waddr_in_range);

  property p_raddr_in_range;
    @(posedge i_clk) i_re |-> (32'(i_raddr) < WORDS);
  endproperty
  a_raddr_in_range : assert property (p_raddr_in_range);
`endif

endmodule

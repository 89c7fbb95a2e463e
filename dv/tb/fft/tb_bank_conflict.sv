// Forces two reads into one bank of an FFT buffer, which the conflict assertion must catch.
module tb_bank_conflict;

  localparam int unsigned FFT_POINTS = 1024;
  localparam int unsigned LOG2N = $clog2(FFT_POINTS);

  logic                  clk;
  logic                  rst_n;
  logic                  rd_valid;
  logic [3:0][LOG2N-1:0] rd_point;
  logic [3:0][     15:0] rd_data;
  logic [7:0]            max_value;

  mls_fft_buffer #(
      .FFT_POINTS(FFT_POINTS)
  ) u_buffer (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_rd_valid (rd_valid),
      .i_rd_point (rd_point),
      .o_rd_data  (rd_data),
      .i_wr_valid (1'b0),
      .i_wr_point ('0),
      .i_wr_data  ('0),
      .i_ld_valid (1'b0),
      .i_ld_point ('0),
      .i_ld_data  ('0),
      .i_max_clear(1'b0),
      .o_max      (max_value)
  );

  always #1 clk = !clk;

  initial begin
    clk      = 1'b0;
    rst_n    = 1'b0;
    rd_valid = 1'b0;
    rd_point = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // Points 0..3 fall in four banks
    @(posedge clk);
    rd_valid <= 1'b1;
    rd_point <= {LOG2N'(3), LOG2N'(2), LOG2N'(1), LOG2N'(0)};

    // Points 1 and 4 share bank 1
    @(posedge clk);
    rd_point <= {LOG2N'(3), LOG2N'(2), LOG2N'(4), LOG2N'(1)};
    @(posedge clk);
    rd_valid <= 1'b0;
    repeat (3) @(posedge clk);
    $display("conflict testbench finished, data %h max %h", rd_data, max_value);
    $finish;
  end

endmodule

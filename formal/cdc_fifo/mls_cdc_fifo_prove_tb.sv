// Random legal traffic for the asynchronous FIFO harness at full size, so the simulator checks its properties.
module mls_cdc_fifo_prove_tb;

  localparam int unsigned WIDTH = 9;
  localparam int unsigned DEPTH = 16;
  localparam int unsigned PTR_W = $clog2(DEPTH) + 1;
  localparam int unsigned READS = 20000;

  logic                    wr_clk;
  logic                    wr_rst_n;
  logic                    wr_valid;
  logic        [WIDTH-1:0] wr_data;
  logic                    rd_clk;
  logic                    rd_rst_n;
  logic                    rd_pop;
  logic                    track;
  int unsigned             wr_half;
  int unsigned             rd_half;
  int unsigned             tracked_left;
  int unsigned             full_seen;

  mls_cdc_fifo_prove #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_prove (
      .i_wr_clk  (wr_clk),
      .i_wr_rst_n(wr_rst_n),
      .i_wr_valid(wr_valid),
      .i_wr_data (wr_data),
      .i_rd_clk  (rd_clk),
      .i_rd_rst_n(rd_rst_n),
      .i_rd_pop  (rd_pop),
      .i_track   (track)
  );

  // CLOCKS
  // Half periods are drawn per run, so either side can be the faster one. They are never
  // zero, which lint cannot see.
  initial begin
    wr_half = $urandom_range(9, 2);
    rd_half = $urandom_range(9, 2);
    $display("cdc fifo: write half period %0d, read half period %0d", wr_half, rd_half);
  end

  // verilator lint_off ZERODLY
  initial begin
    wr_clk = 1'b0;
    #1;
    forever #(wr_half) wr_clk = ~wr_clk;
  end

  initial begin
    rd_clk = 1'b0;
    #2;
    forever #(rd_half) rd_clk = ~rd_clk;
  end
  // verilator lint_on ZERODLY

  // WRITE SIDE
  // The write side leaves reset after the core, as the harness requires, and offers no
  // write while the FIFO shows full
  initial begin
    wr_rst_n = 1'b0;
    wr_valid = 1'b0;
    wr_data  = '0;
    track    = 1'b0;
    wait (rd_rst_n);
    repeat (4) @(negedge wr_clk);
    wr_rst_n = 1'b1;
    forever begin
      @(negedge wr_clk);
      wr_valid = !u_prove.wr_full && ($urandom_range(99) < 80);
      wr_data  = WIDTH'($urandom);
      track    = ($urandom_range(7) == 0);
    end
  end

  // READ SIDE
  // The core pops only what its fill count shows, in bursts and pauses so the FIFO fills
  initial begin
    rd_rst_n     = 1'b0;
    rd_pop       = 1'b0;
    tracked_left = 0;
    full_seen    = 0;
    repeat (4) @(negedge rd_clk);
    rd_rst_n = 1'b1;

    for (int cycle = 0; cycle < READS; cycle++) begin
      logic pause;
      pause  = (cycle / 100) % 3 == 2;
      rd_pop = (u_prove.rd_fill != '0) && !pause && ($urandom_range(99) < 70);
      @(posedge rd_clk);
      if (u_prove.track_leave) begin
        tracked_left++;
      end
      if (u_prove.rd_fill == PTR_W'(DEPTH)) begin
        full_seen++;
      end
      @(negedge rd_clk);
    end

    if (tracked_left == 0 || full_seen == 0) begin
      $error("traffic too thin: %0d tracked entries, %0d full cycles", tracked_left, full_seen);
    end
    $display("cdc fifo: %0d tracked entries checked, %0d full cycles", tracked_left, full_seen);
    $finish;
  end

endmodule

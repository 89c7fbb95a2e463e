// Random legal traffic for the job queue harness, so the simulator checks its properties.
module mls_regs_jobq_prove_tb;

  localparam int unsigned CYCLES = 20000;

  logic               clk;
  logic               rst_n;
  logic               wr_valid;
  logic        [ 5:0] wr_addr;
  logic        [31:0] wr_data;
  logic        [ 3:0] wr_strb;
  logic        [ 5:0] rd_addr;
  logic               job_ready;
  logic               fft_busy;
  logic        [31:0] half_bin_word;
  logic        [31:0] half_bin_word_e1;
  logic               track;
  int unsigned        tracked_left;
  int unsigned        refused;

  mls_regs_jobq_prove u_prove (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_wr_valid        (wr_valid),
      .i_wr_addr         (wr_addr),
      .i_wr_data         (wr_data),
      .i_wr_strb         (wr_strb),
      .i_rd_addr         (rd_addr),
      .i_job_ready       (job_ready),
      .i_fft_busy        (fft_busy),
      .i_half_bin_word   (half_bin_word),
      .i_half_bin_word_e1(half_bin_word_e1),
      .i_track           (track)
  );

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // STIMULUS
  // Mostly staging writes and pushes, with the engine slow for long stretches so the queue
  // fills, and a rare flush
  initial begin
    rst_n            = 1'b0;
    wr_valid         = 1'b0;
    wr_addr          = '0;
    wr_data          = '0;
    wr_strb          = '0;
    rd_addr          = '0;
    job_ready        = 1'b0;
    fft_busy         = 1'b0;
    half_bin_word    = '0;
    half_bin_word_e1 = '0;
    track            = 1'b0;
    tracked_left     = 0;
    refused          = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      int unsigned choice;
      logic        slow;
      slow     = (cycle / 300) % 2 == 1;
      choice   = $urandom_range(99);
      wr_valid = (choice < 70);
      wr_data  = $urandom;
      wr_strb  = 4'($urandom);
      if (choice < 30) begin
        wr_addr = {1'b0, 3'($urandom), 2'b00};
        // Keep most grid steps near the limit of 21 points a sample
        if (wr_addr == 6'h14) begin
          wr_data[31:24] = 8'($urandom_range(23));
        end
      end else if (choice < 68) begin
        wr_addr = 6'h20;
      end else begin
        wr_addr = 6'h28;
        wr_data = {30'd0, 1'b0, ($urandom_range(19) == 0)};
      end
      rd_addr   = 6'($urandom);
      job_ready = ($urandom_range(99) < (slow ? 10 : 50));
      fft_busy  = 1'($urandom);
      if ($urandom_range(15) == 0) begin
        half_bin_word    = $urandom;
        half_bin_word_e1 = $urandom;
      end
      track = ($urandom_range(7) == 0);
      @(posedge clk);
      if (u_prove.track_leave) begin
        tracked_left++;
      end
      if (u_prove.wr_error) begin
        refused++;
      end
      @(negedge clk);
    end

    if (tracked_left == 0 || refused == 0) begin
      $error("traffic too thin: %0d tracked jobs left, %0d pushes refused", tracked_left, refused);
    end
    $display("job queue: %0d tracked jobs checked, %0d pushes refused", tracked_left, refused);
    $finish;
  end

endmodule

// Stimulus player for the peak search; reads cycles from a file, prints results.
module tb_peak
  import mls_pkg::*;
#(
    parameter int unsigned FFT_POINTS = 1024
);

  logic                           clk;
  logic                           rst_n;
  logic                           valid;
  logic                           job_start;
  logic                           bin_start;
  logic                           bin_end;
  logic                           job_end;
  logic signed [7:0]              bin;
  logic        [7:0]              exponent;
  logic        [3:0][       15:0] data;
  logic        [3:0][POINT_W-1:0] tau;
  acq_job_t                       job;
  stime_t                         start_time;
  logic                           capture_bad;
  logic                           aborted;
  logic        [31:0]             saturated;
  logic                           busy;
  logic        [MAX_CHANNELS-1:0] code_busy;
  logic                           result_valid;
  logic                           result_ready;
  acq_result_t                    result;
  logic                           cand_valid;
  logic                           cand_ready;
  acq_result_t                    cand;
  acq_job_t                       cand_job;

  mls_peak #(
      .FFT_POINTS(FFT_POINTS)
  ) u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_valid       (valid),
      .i_job_start   (job_start),
      .i_bin_start   (bin_start),
      .i_bin_end     (bin_end),
      .i_job_end     (job_end),
      .i_bin         (bin),
      .i_exponent    (exponent),
      .i_data        (data),
      .i_tau         (tau),
      .i_job         (job),
      .i_start_time  (start_time),
      .i_capture_bad (capture_bad),
      .i_aborted     (aborted),
      .i_saturated   (saturated),
      .o_busy        (busy),
      .o_code_busy   (code_busy),
      .o_result_valid(result_valid),
      .i_result_ready(result_ready),
      .o_result      (result),
      .o_cand_valid  (cand_valid),
      .i_cand_ready  (cand_ready),
      .o_cand        (cand),
      .o_cand_job    (cand_job)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // RANDOM HAND-OFF STALLS
  int unsigned seed;
  always_ff @(posedge clk) begin
    result_ready <= ($urandom % 4) != 0;
    cand_ready   <= ($urandom % 3) != 0;
  end

  // RESULT LOG
  int out_fd;
  int results_seen;
  int cands_seen;

  task automatic print_result(input string tag, input acq_result_t r, input logic [7:0] job_id);
    $fwrite(out_fd, "%s %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", tag, job_id, r.id,
            r.channel, r.start, r.capture_bad, r.aborted, r.pass_floor, r.pass_second, r.count,
            r.floor_sum, r.floor_exponent, r.saturated);
    for (int k = 0; k < CANDIDATES; k++) begin
      $fwrite(out_fd, " %0d", r.cands[k]);
    end
    $fwrite(out_fd, "\n");
  endtask

  always @(posedge clk) begin
    if (rst_n && result_valid && result_ready) begin
      print_result("R", result, result.id);
      results_seen++;
    end
    if (rst_n && cand_valid && cand_ready) begin
      print_result("K", cand, cand_job.id);
      cands_seen++;
    end
  end

  // BUSY AND CODE OWNERSHIP
  // Busy covers the job end and every result or candidate not yet taken, and
  // marks exactly the channel of the job being finished.
  logic [MAX_CHANNELS-1:0] job_channel_mask;
  logic                    busy_seen;

  assign job_channel_mask = MAX_CHANNELS'(1) << job.channel;

  always @(posedge clk) begin
    if (rst_n) begin
      if ((job_end || result_valid || cand_valid) && !busy) begin
        $fatal(1, "busy low with a job end or a result pending");
      end
      if (code_busy != (busy ? job_channel_mask : '0)) begin
        $fatal(1, "code_busy %h, busy %0d, channel %0d", code_busy, busy, job.channel);
      end
      if (busy) busy_seen = 1'b1;
    end
  end

  // STIMULUS
  initial begin
    int    in_fd;
    int    code;
    string kind;
    string line;
    int    f[20];
    longint unsigned stamp;
    int    expected_results;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    in_fd  = $fopen("stim.txt", "r");
    out_fd = $fopen("dut.txt", "w");
    if (in_fd == 0 || out_fd == 0) $fatal(1, "cannot open stimulus or output file");

    rst_n            = 1'b0;
    valid            = 1'b0;
    job_start        = 1'b0;
    bin_start        = 1'b0;
    bin_end          = 1'b0;
    job_end          = 1'b0;
    bin              = '0;
    exponent         = '0;
    data             = '0;
    tau              = '0;
    job              = '0;
    start_time       = '0;
    capture_bad      = 1'b0;
    aborted          = 1'b0;
    saturated        = '0;
    busy_seen        = 1'b0;
    expected_results = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    while ($fgets(
        line, in_fd
    ) != 0) begin
      code = $sscanf(line, "%s", kind);
      if (code != 1) continue;
      if (kind == "J") begin
        code = $sscanf(
            line,
            "J %d %d %d %d %d %d %d %d %d %d %d",
            f[0],
            f[1],
            f[2],
            f[3],
            f[4],
            f[5],
            f[6],
            stamp,
            f[8],
            f[9],
            f[10]
        );
        job = '0;
        job.id = 8'(f[0]);
        job.channel = chan_t'(f[1]);
        job.window = 16'(f[2]);
        job.bin_count = 9'(f[3]);
        job.thr_floor = 16'(f[4]);
        job.thr_second = 16'(f[5]);
        job.confirm = f[6][0];
        job.signal_type = acq_signal_e'(f[10][1:0]);
        start_time = stamp;
        capture_bad = f[8][0];
        saturated = 32'(f[9]);
        expected_results++;
      end else if (kind == "C") begin
        code = $sscanf(
            line,
            "C %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
            f[0],
            f[1],
            f[2],
            f[3],
            f[4],
            f[5],
            f[6],
            f[7],
            f[8],
            f[9],
            f[10],
            f[11],
            f[12],
            f[13],
            f[14],
            f[15]
        );
        valid     <= f[0][0];
        job_start <= f[1][0];
        bin_start <= f[2][0];
        bin_end   <= f[3][0];
        job_end   <= f[4][0];
        aborted   <= f[5][0];
        bin       <= 8'(f[6]);
        exponent  <= 8'(f[7]);
        for (int i = 0; i < 4; i++) begin
          data[i] <= 16'(f[8+i]);
          tau[i]  <= POINT_W'(f[12+i]);
        end
        @(posedge clk);
      end else if (kind == "W") begin
        // Every cycle line sets each stream input once, because a second
        // nonblocking write in the same step was seen to be dropped.
        valid     <= 1'b0;
        job_start <= 1'b0;
        bin_start <= 1'b0;
        bin_end   <= 1'b0;
        job_end   <= 1'b0;
        aborted   <= 1'b0;
        // Next job only after the previous result has gone out on both ports.
        code = $sscanf(line, "W %d", f[0]);
        f[1] = 0;
        while (results_seen < expected_results || result_valid || cand_valid) begin
          @(posedge clk);
          f[1]++;
          if (f[1] > 10000) $fatal(1, "no result for job %0d", job.id);
        end
        repeat (f[0]) @(posedge clk);
        // The pipeline has drained once both ports are served.
        if (busy) $fatal(1, "busy after the hand-off of job %0d", job.id);
      end else begin
        $fatal(1, "bad stimulus line %s", kind);
      end
    end
    repeat (200) @(posedge clk);
    $fclose(out_fd);
    if (!busy_seen) $fatal(1, "busy never seen");
    $display("tb_peak: %0d results, %0d candidate hand-offs", results_seen, cands_seen);
    $finish;
  end

endmodule

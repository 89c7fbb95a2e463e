// Stimulus player for the capture unit; one sample per 22-cycle frame.
module tb_capture
  import mls_pkg::*;
#(
    parameter int unsigned FFT_POINTS = 1024
);

  logic                       clk;
  logic                       rst_n;
  logic                       tick;
  stime_t                     sample_time;
  sample_pair_t               sample;
  glb_cfg_t                   glb_cfg;
  logic                       start;
  acq_job_t                   job;
  logic                       abort;
  logic                       busy;
  logic                       done;
  logic                       bad;
  stime_t                     start_time;
  logic                       wr_valid;
  logic         [POINT_W-1:0] wr_addr;
  logic         [       15:0] wr_data;

  mls_acq_capture #(
      .FFT_POINTS(FFT_POINTS)
  ) u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_tick      (tick),
      .i_time      (sample_time),
      .i_sample    (sample),
      .i_glb_cfg   (glb_cfg),
      .i_start     (start),
      .i_job       (job),
      .i_abort     (abort),
      .o_busy      (busy),
      .o_done      (done),
      .o_bad       (bad),
      .o_start_time(start_time),
      .o_wr_valid  (wr_valid),
      .o_wr_addr   (wr_addr),
      .o_wr_data   (wr_data)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  int out_fd;
  int writes;
  int dones;

  always @(posedge clk) begin
    if (rst_n && wr_valid) begin
      $fwrite(out_fd, "P %0d %0d\n", wr_addr, wr_data);
      writes++;
    end
    if (rst_n && done) begin
      $fwrite(out_fd, "D %0d %0d\n", start_time, bad);
      dones++;
    end
  end

  initial begin
    int                     in_fd;
    int                     code;
    string                  line;
    int                     f          [8];
    logic            [31:0] words      [3];
    longint unsigned        step;
    longint unsigned        base_time;
    int                     start_tick;
    int                     frame;
    int                     timeout;

    in_fd  = $fopen("stim.txt", "r");
    out_fd = $fopen("dut.txt", "w");
    if (in_fd == 0 || out_fd == 0) $fatal(1, "cannot open stimulus or output file");

    rst_n       = 1'b0;
    tick        = 1'b0;
    sample_time = '0;
    sample      = '0;
    glb_cfg     = '0;
    start       = 1'b0;
    job         = '0;
    abort       = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    $fwrite(out_fd, "B %0d %0d\n", bad, busy);

    code = $fgets(line, in_fd);
    code = $sscanf(
        line,
        "J %d %d %d %d %d %d %d %d %d %d",
        f[0],
        f[1],
        f[2],
        words[0],
        words[1],
        words[2],
        step,
        base_time,
        start_tick,
        f[3]
    );
    if (code != 10) $fatal(1, "bad job line");
    job.carr_word         = words[0];
    glb_cfg.half_bin_word = words[1];
    job.dwell             = words[2];
    job.step              = $bits(job.step)'(step);
    job.band              = band_e'(f[0][0]);
    job.half_bin          = f[1][0];
    job.half_bin_word     = f[1][0] ? words[1] : 32'd0;
    job.cap_shift         = 3'(f[2]);

    frame                 = 0;
    while ($fgets(
        line, in_fd
    ) != 0) begin
      code = $sscanf(line, "S %d %d %d %d %d %d", f[0], f[1], f[2], f[3], f[4], f[5]);
      if (code != 6) $fatal(1, "bad sample line");
      for (int cycle = 0; cycle < FRAME_CYCLES; cycle++) begin
        tick  <= cycle == 0;
        start <= (frame == start_tick) && (cycle == 3);
        if (cycle == 0) begin
          sample_time   <= base_time + longint'(frame);
          sample.l1.i   <= level_t'(f[0]);
          sample.l1.q   <= level_t'(f[1]);
          sample.l1.bad <= f[2][0];
          sample.l2.i   <= level_t'(f[3]);
          sample.l2.q   <= level_t'(f[4]);
          sample.l2.bad <= f[5][0];
        end
        @(posedge clk);
      end
      frame++;
    end
    tick  <= 1'b0;
    start <= 1'b0;
    timeout = 0;
    while (dones == 0 && timeout < 1000) begin
      @(posedge clk);
      timeout++;
    end
    repeat (30) @(posedge clk);
    $fclose(out_fd);
    $display("tb_capture: %0d writes, %0d done pulses", writes, dones);
    $finish;
  end

endmodule

// Random candidates, requests, aborts and reruns for the dispatch harness, so the simulator checks its properties.
module mls_verify_target_prove_tb;

  import mls_pkg::*;
  import mls_verify_pkg::*;

  localparam int unsigned CYCLES = 40000;
  localparam int unsigned CHANNELS = 4;

  logic                     clk;
  logic                     rst_n;
  reacq_cfg_t               reacq;
  logic                     cand_valid;
  acq_result_t              cand;
  acq_job_t                 cand_job;
  logic                     req_valid;
  task_e                    req_kind;
  estimate_t                req;
  logic                     abort_valid;
  chan_t                    abort_channel;
  logic                     rerun_valid;
  chan_t                    rerun_channel;
  logic        [GROUPS-1:0] task_end;
  logic                     cand_taken;
  int unsigned              handovers;
  int unsigned              replaced;

  mls_verify_target_prove #(
      .CHANNELS(CHANNELS)
  ) u_prove (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_reacq        (reacq),
      .i_cand_valid   (cand_valid),
      .i_cand         (cand),
      .i_cand_job     (cand_job),
      .i_req_valid    (req_valid),
      .i_req_kind     (req_kind),
      .i_req          (req),
      .i_abort_valid  (abort_valid),
      .i_abort_channel(abort_channel),
      .i_rerun_valid  (rerun_valid),
      .i_rerun_channel(rerun_channel),
      .i_end          (task_end)
  );

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // STIMULUS
  // Channel numbers run past the build so that out-of-range requests are seen, and tasks end
  // at random so that groups and channels fill and drain
  initial begin
    rst_n         = 1'b0;
    reacq         = '0;
    cand_valid    = 1'b0;
    cand          = '0;
    cand_job      = '0;
    req_valid     = 1'b0;
    req_kind      = TASK_REACQ;
    req           = '0;
    abort_valid   = 1'b0;
    abort_channel = '0;
    rerun_valid   = 1'b0;
    rerun_channel = '0;
    task_end      = '0;
    cand_taken    = 1'b0;
    handovers     = 0;
    replaced      = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      if (!cand_valid || cand_taken) begin
        cand_valid               = ($urandom_range(99) < 20);
        cand                     = '0;
        cand.count               = 4'($urandom_range(0, 3));
        cand.capture_bad         = ($urandom_range(9) == 0);
        cand_job                 = '0;
        cand_job.channel         = chan_t'($urandom_range(0, CHANNELS - 1));
        cand_job.confirm         = ($urandom_range(3) != 0);
      end
      req_valid     = ($urandom_range(99) < 15);
      req_kind      = task_e'($urandom_range(0, 2));
      req           = '0;
      req.channel   = chan_t'($urandom_range(0, CHANNELS + 1));
      abort_valid   = ($urandom_range(99) < 5);
      abort_channel = chan_t'($urandom_range(0, CHANNELS + 1));
      rerun_valid   = ($urandom_range(99) < 5);
      rerun_channel = chan_t'($urandom_range(0, CHANNELS + 1));
      for (int group = 0; group < int'(GROUPS); group++) begin
        task_end[group] = ($urandom_range(99) < 4);
      end
      cand_taken = cand_valid && u_prove.cand_ready;
      @(posedge clk);
      if (u_prove.handover_start) begin
        handovers++;
      end
      if (|(u_prove.reacq_flag_r & u_prove.handover_flag)) begin
        replaced++;
      end
      @(negedge clk);
    end

    if (handovers < 20 || replaced < 20) begin
      $error("too few handovers (%0d) or replaced reacquisitions (%0d)", handovers, replaced);
    end
    $display("verify target: %0d handover starts, %0d replaced reacquisitions", handovers, replaced);
    $finish;
  end

endmodule

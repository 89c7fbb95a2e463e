// Random traffic for the handover harness, with the units that the proof cuts driven at random, so the simulator checks its property.
module mls_verify_handover_prove_tb;

  import mls_pkg::*;
  import mls_verify_pkg::*;

  localparam int unsigned CYCLES = 20000;
  localparam int unsigned CHANNELS = 4;

  logic                                      clk;
  logic                                      rst_n;
  logic                                      tick;
  logic            [      FRAME_W-1:0]       frame_cycle;
  stime_t                                    sample_time;
  sample_pair_t                              sample;
  chan_cfg_t       [     CHANNELS-1:0]       chan_cfg;
  logic            [     CHANNELS-1:0][2:0]  chan_state;
  logic            [     CHANNELS-1:0]       load_busy;
  logic                                      cand_valid;
  acq_result_t                               cand;
  acq_job_t                                  cand_job;
  logic                                      req_valid;
  task_e                                     req_kind;
  estimate_t                                 req;
  logic                                      abort_valid;
  chan_t                                     abort_channel;
  logic                                      rerun_valid;
  chan_t                                     rerun_channel;
  logic            [        LANES-1:0]       cr_ready;
  logic            [        LANES-1:0]       cr_rvalid;
  code_word_t      [        LANES-1:0]       cr_rdata;
  logic                                      event_ready;
  int unsigned                               handover_loads;
  int unsigned                               target_stops;

  mls_verify_handover_prove #(
      .CHANNELS(CHANNELS)
  ) u_prove (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_tick         (tick),
      .i_frame_cycle  (frame_cycle),
      .i_time         (sample_time),
      .i_sample       (sample),
      .i_glb_cfg      ('0),
      .i_chan_cfg     (chan_cfg),
      .i_chan_state   (chan_state),
      .i_load_busy    (load_busy),
      .i_reg_req      ('0),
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
      .i_cr_ready     (cr_ready),
      .i_cr_rvalid    (cr_rvalid),
      .i_cr_rdata     (cr_rdata),
      .i_event_ready  (event_ready)
  );

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // CUT UNITS
  // The proof leaves the outputs of each group's phase, dwell, cache and generator blocks and of
  // the register block free. Here the flags that move a task on are drawn at random instead, so
  // tasks reach their loads without a signal in the samples.
  logic       [GROUPS-1:0] prop_busy;
  logic       [GROUPS-1:0] prop_done;
  logic       [GROUPS-1:0] round_done;
  logic       [GROUPS-1:0] success;
  logic       [GROUPS-1:0] failure;
  logic       [GROUPS-1:0] confirmed;
  logic       [GROUPS-1:0] cl_stage;
  logic       [GROUPS-1:0] fine_done;
  logic       [GROUPS-1:0] refine;
  logic       [GROUPS-1:0] cache_full;
  logic       [GROUPS-1:0] inflight;
  logic       [GROUPS-1:0] lfsr_ready;
  logic       [GROUPS-1:0] place_ready;
  logic       [GROUPS-1:0] place_quiet;
  logic       [GROUPS-1:0] place_busy;
  stime_t                  start_sample [GROUPS];
  reacq_cfg_t              reacq;

  initial begin
    force u_prove.u_dut.reacq_cfg = reacq;
  end

  for (genvar group = 0; group < GROUPS; group++) begin : g_cut
    initial begin
      force u_prove.u_dut.g_group[group].u_task.prop_busy      = prop_busy[group];
      force u_prove.u_dut.g_group[group].u_task.prop_done      = prop_done[group];
      force u_prove.u_dut.g_group[group].u_task.round_done     = round_done[group];
      force u_prove.u_dut.g_group[group].u_task.success        = success[group];
      force u_prove.u_dut.g_group[group].u_task.failure        = failure[group];
      force u_prove.u_dut.g_group[group].u_task.confirmed      = confirmed[group];
      force u_prove.u_dut.g_group[group].u_task.cl_stage_r     = cl_stage[group];
      force u_prove.u_dut.g_group[group].u_task.fine_done      = fine_done[group];
      force u_prove.u_dut.g_group[group].u_task.refine         = refine[group];
      force u_prove.u_dut.g_group[group].u_task.cache_full     = cache_full[group];
      force u_prove.u_dut.g_group[group].u_task.fetch_inflight = inflight[group];
      force u_prove.u_dut.g_group[group].u_task.lfsr_ready     = lfsr_ready[group];
      force u_prove.u_dut.g_group[group].u_task.place_ready    = place_ready[group];
      force u_prove.u_dut.g_group[group].u_task.place_quiet    = place_quiet[group];
      force u_prove.u_dut.g_group[group].u_task.place_busy     = place_busy[group];
      force u_prove.u_dut.g_group[group].u_task.start_sample_r = start_sample[group];
    end

    // A target check that stops a handover at its load
    always @(posedge clk) begin
      if (rst_n && (u_prove.u_dut.g_group[group].u_task.state_r == TASK_LOAD) &&
          u_prove.u_dut.g_group[group].u_task.target_lost) begin
        target_stops++;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && u_prove.handover_load) begin
      handover_loads++;
    end
  end

  // STIMULUS
  task automatic draw_cut();
    for (int group = 0; group < int'(GROUPS); group++) begin
      prop_busy[group]    = ($urandom_range(99) < 10);
      prop_done[group]    = ($urandom_range(99) < 50);
      round_done[group]   = ($urandom_range(99) < 20);
      success[group]      = ($urandom_range(99) < 70);
      failure[group]      = ($urandom_range(99) < 20);
      confirmed[group]    = ($urandom_range(99) < 70);
      cl_stage[group]     = ($urandom_range(99) < 50);
      fine_done[group]    = ($urandom_range(99) < 10);
      refine[group]       = ($urandom_range(99) < 20);
      cache_full[group]   = ($urandom_range(99) < 60);
      inflight[group]     = ($urandom_range(99) < 10);
      lfsr_ready[group]   = ($urandom_range(99) < 80);
      place_ready[group]  = ($urandom_range(99) < 70);
      place_quiet[group]  = ($urandom_range(99) < 70);
      place_busy[group]   = ($urandom_range(99) < 20);
      start_sample[group] = sample_time + stime_t'($urandom_range(0, 1));
    end
  endtask

  initial begin
    rst_n          = 1'b0;
    tick           = 1'b0;
    frame_cycle    = '0;
    sample_time    = '0;
    sample         = '0;
    load_busy      = '0;
    cand_valid     = 1'b0;
    cand           = '0;
    cand_job       = '0;
    req_valid      = 1'b0;
    req_kind       = TASK_REACQ;
    req            = '0;
    abort_valid    = 1'b0;
    abort_channel  = '0;
    rerun_valid    = 1'b0;
    rerun_channel  = '0;
    cr_ready       = '0;
    cr_rvalid      = '0;
    cr_rdata       = '0;
    event_ready    = 1'b1;
    handover_loads = 0;
    target_stops   = 0;
    reacq          = '0;
    reacq.dwell    = 32'd256;
    reacq.dwell_l2 = 32'd256;
    reacq.step     = 32'd1000;
    reacq.m        = 4'd1;
    reacq.n        = 4'd2;
    reacq.threshold = 8'd16;
    for (int channel = 0; channel < int'(CHANNELS); channel++) begin
      chan_cfg[channel]             = '0;
      chan_cfg[channel].signal_type = (channel[0] == 1'b0) ? SIG_L1C : SIG_L2C;
      chan_cfg[channel].band        = (channel[0] == 1'b0) ? BAND_L1 : BAND_L2;
      chan_cfg[channel].code_len    = CHIP_W'(1023);
      chan_cfg[channel].cl_len      = 20'(CL_PERIODS * 1023);
      chan_state[channel]           = 3'($urandom_range(0, 5));
    end
    draw_cut();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      tick        = ($urandom_range(99) < 30);
      frame_cycle = (frame_cycle == FRAME_W'(21)) ? '0 : frame_cycle + 1'b1;
      if (tick) begin
        sample_time = sample_time + 1'b1;
      end
      sample      = sample_pair_t'($urandom);
      // Channel states hold for a while and then jump to any state, so that some change while a
      // handover runs and some at its load.
      for (int channel = 0; channel < int'(CHANNELS); channel++) begin
        if ($urandom_range(99) < 2) begin
          chan_state[channel] = 3'($urandom_range(0, 5));
        end
      end
      load_busy   = CHANNELS'($urandom) & CHANNELS'($urandom);
      cand_valid  = ($urandom_range(99) < 3);
      cand        = '0;
      cand.count  = 4'($urandom_range(0, 3));
      cand_job    = '0;
      cand_job.channel = chan_t'($urandom_range(0, CHANNELS - 1));
      cand_job.confirm = ($urandom_range(3) != 0);
      req_valid   = ($urandom_range(99) < 5);
      req_kind    = ($urandom_range(3) == 0) ? TASK_REACQ : TASK_HANDOVER;
      req         = '0;
      req.channel = chan_t'($urandom_range(0, CHANNELS));
      req.phase.code_rate = $urandom | 32'd1;
      req.phase.chip      = CHIP_W'($urandom_range(0, 500));
      abort_valid   = ($urandom_range(99) < 1);
      abort_channel = chan_t'($urandom_range(0, CHANNELS - 1));
      rerun_valid   = ($urandom_range(99) < 1);
      rerun_channel = chan_t'($urandom_range(0, CHANNELS - 1));
      cr_ready    = LANES'($urandom);
      cr_rvalid   = LANES'($urandom);
      cr_rdata    = {$urandom, $urandom, $urandom, $urandom};
      event_ready = ($urandom_range(99) < 80);
      draw_cut();
      @(negedge clk);
    end

    if (handover_loads < 10 || target_stops < 10) begin
      $error("too few handover loads (%0d) or stops at the load (%0d)", handover_loads, target_stops);
    end
    $display("handover target: %0d handover loads, %0d stopped at the load", handover_loads, target_stops);
    $finish;
  end

endmodule

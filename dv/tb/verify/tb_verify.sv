// Flat-port wrapper around the verification unit for the C++ testbench.
module tb_verify
  import mls_pkg::*;
#(
    parameter int unsigned CHANNELS   = 4,
    parameter int unsigned CODE_CHIPS = 1023,
    parameter int unsigned FFT_POINTS = 1024
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_tick,
    input  logic [ FRAME_W-1:0] i_frame_cycle,
    input  logic [        63:0] i_time,
    input  logic [         4:0] i_l1_i,
    input  logic [         4:0] i_l1_q,
    input  logic                i_l1_bad,
    input  logic [        32:0] i_tmboc_mask,
    input  logic [        31:0] i_update_delay,
    input  logic [        31:0] i_half_bin_word,
    input  logic [  CHIP_W-1:0] i_code_len,
    input  logic [CHANNELS-1:0] i_load_busy,
    input  logic [        31:0] i_cm_taps,
    input  logic [        31:0] i_cm_init,
    input  logic [        31:0] i_cl_taps,
    input  logic [        31:0] i_cl_init,
    input  logic [        19:0] i_cl_len,
    input  logic [CHANNELS-1:0] i_l2c,            // channels set to L2C
    input  logic [CHANNELS-1:0] i_e1,             // channels set to E1
    input  logic [         2:0] i_chan_state,     // state of every channel
    output logic [CHANNELS-1:0] o_code_busy,

    // REGISTERS
    input  logic        i_reg_valid,
    input  logic        i_reg_write,
    input  logic [11:0] i_reg_addr,
    input  logic [31:0] i_reg_wdata,
    output logic        o_reg_ready,
    output logic        o_reg_error,
    output logic [31:0] o_reg_rdata,

    // CANDIDATES
    input  logic                     i_cand_valid,
    output logic                     o_cand_ready,
    input  logic [              7:0] i_job_id,
    input  logic [       CHAN_W-1:0] i_job_channel,
    input  logic                     i_job_band,
    input  logic [              1:0] i_job_signal,
    input  logic                     i_job_half_bin,
    input  logic                     i_job_confirm,
    input  logic [             31:0] i_job_carr_word,
    input  logic [             31:0] i_job_code_rate,
    input  logic [             31:0] i_job_dwell,
    input  logic [             39:0] i_job_step,
    input  logic [              3:0] i_job_m,
    input  logic [              3:0] i_job_n,
    input  logic [              7:0] i_job_thr,
    input  logic [             19:0] i_job_cl_chip,
    input  logic [             63:0] i_res_start,
    input  logic [              3:0] i_res_count,
    input  logic                     i_res_bad,
    input  logic [CANDIDATES*16-1:0] i_res_points,
    input  logic [ CANDIDATES*8-1:0] i_res_bins,

    // REQUESTS
    input logic              i_req_valid,
    input logic [       1:0] i_req_kind,
    input logic [CHAN_W-1:0] i_req_channel,
    input logic [      63:0] i_req_sample,
    input logic [      31:0] i_req_carr_cycles,
    input logic [      31:0] i_req_carr_frac,
    input logic [      31:0] i_req_carr_rate,
    input logic [      15:0] i_req_epoch,
    input logic [CHIP_W-1:0] i_req_chip,
    input logic [      31:0] i_req_code_frac,
    input logic [      31:0] i_req_code_rate,
    input logic [      31:0] i_req_cl_state,
    input logic [      19:0] i_req_cl_count,
    input logic              i_abort_valid,
    input logic [CHAN_W-1:0] i_abort_channel,
    input logic              i_rerun_valid,
    input logic [CHAN_W-1:0] i_rerun_channel,

    // STATE LOAD
    output logic               o_hend_valid,
    output logic [ CHAN_W-1:0] o_hend_target,
    output logic               o_hend_loaded,
    output logic               o_load_valid,
    output logic [ CHAN_W-1:0] o_load_channel,
    output logic [        1:0] o_load_kind,
    output logic [       63:0] o_load_apply,
    output logic [       31:0] o_load_carr_cycles,
    output logic [       31:0] o_load_carr_frac,
    output logic [       31:0] o_load_carr_rate,
    output logic [EPOCH_W-1:0] o_load_epoch,
    output logic [ CHIP_W-1:0] o_load_chip,
    output logic [       31:0] o_load_code_frac,
    output logic [       31:0] o_load_code_rate,
    output logic [        5:0] o_load_chip_mod33,
    output logic [       10:0] o_load_sec_index,
    output logic [       31:0] o_load_cm_state,
    output logic [       31:0] o_load_cl_state,
    output logic [       19:0] o_load_cl_count,

    // CODE READERS
    output logic [       LANES-1:0] o_cr_valid,
    input  logic [       LANES-1:0] i_cr_ready,
    output logic [LANES*SLOT_W-1:0] o_cr_slot,
    output logic [     LANES*9-1:0] o_cr_word,
    input  logic [       LANES-1:0] i_cr_rvalid,
    input  logic [    LANES*32-1:0] i_cr_pilot,
    input  logic [       LANES-1:0] i_cr_ok,

    // CODE RELOADS
    output logic [  LANES*SLOTS-1:0] o_reload_raise,
    input  logic [       LANES-1:0] i_reload_done,
    input  logic [LANES*SLOT_W-1:0] i_reload_slot,
    input  logic [       LANES-1:0] i_reload_ok,

    // EVENTS
    output logic         o_event_valid,
    input  logic         i_event_ready,
    output logic [  7:0] o_event_code,
    output logic [  7:0] o_event_channel,
    output logic [  7:0] o_event_id,
    output logic [  7:0] o_event_flags,
    output logic [ 63:0] o_event_sample,
    output logic [127:0] o_event_args
);

  // STRUCTURED SIGNALS
  sample_pair_t  sample;
  glb_cfg_t      glb_cfg;
  chan_cfg_t     chan_cfg  [CHANNELS];
  chan_state_e   chan_state[CHANNELS];
  reg_req_t      reg_req;
  reg_rsp_t      reg_rsp;
  acq_result_t   cand;
  acq_job_t      cand_job;
  estimate_t     req;
  state_load_t   load;
  handover_end_t hend;
  logic          cr_valid  [   LANES];
  logic          cr_ready  [   LANES];
  code_addr_t    cr_addr   [   LANES];
  logic          cr_rvalid [   LANES];
  code_word_t    cr_rdata  [   LANES];
  logic          cr_ok     [   LANES];
  logic [SLOTS-1:0] reload_raise[LANES];
  logic          reload_done[LANES];
  logic [SLOT_W-1:0] reload_slot[LANES];
  logic          reload_ok [   LANES];
  event_t        ev;

  always_comb begin
    sample                = '0;
    sample.l1.i           = level_t'(i_l1_i);
    sample.l1.q           = level_t'(i_l1_q);
    sample.l1.bad         = i_l1_bad;
    sample.l2             = sample.l1;
    glb_cfg               = '0;
    glb_cfg.tmboc_mask    = i_tmboc_mask;
    glb_cfg.update_delay  = i_update_delay;
    glb_cfg.half_bin_word = i_half_bin_word;
    glb_cfg.band_enable   = 2'b01;
  end

  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_channel
    always_comb begin
      chan_cfg[channel]             = '0;
      chan_cfg[channel].signal_type = i_e1[channel] ? SIG_E1 : signal_e'(i_l2c[channel]);
      chan_cfg[channel].code_len    = i_code_len;
      chan_cfg[channel].cm_taps     = i_cm_taps;
      chan_cfg[channel].cm_init     = i_cm_init;
      chan_cfg[channel].cl_taps     = i_cl_taps;
      chan_cfg[channel].cl_init     = i_cl_init;
      chan_cfg[channel].cl_len      = i_cl_len;
      chan_state[channel]           = chan_state_e'(i_chan_state);
    end
  end

  always_comb begin
    reg_req       = '0;
    reg_req.valid = i_reg_valid;
    reg_req.write = i_reg_write;
    reg_req.addr  = i_reg_addr;
    reg_req.wdata = i_reg_wdata;
    reg_req.wstrb = 4'hF;
  end

  assign o_reg_ready = reg_rsp.ready;
  assign o_reg_error = reg_rsp.error;
  assign o_reg_rdata = reg_rsp.rdata;

  always_comb begin
    cand_job             = '0;
    cand_job.id          = i_job_id;
    cand_job.channel     = i_job_channel;
    cand_job.band        = band_e'(i_job_band);
    cand_job.signal_type = acq_signal_e'(i_job_signal);
    cand_job.half_bin    = i_job_half_bin;
    cand_job.half_bin_word = i_job_half_bin ? i_half_bin_word : 32'd0;
    cand_job.confirm     = i_job_confirm;
    cand_job.carr_word   = i_job_carr_word;
    cand_job.code_rate   = i_job_code_rate;
    cand_job.dwell       = i_job_dwell;
    cand_job.step        = i_job_step;
    cand_job.confirm_m   = i_job_m;
    cand_job.confirm_n   = i_job_n;
    cand_job.confirm_thr = i_job_thr;
    cand_job.cl_chip     = i_job_cl_chip;
    cand                 = '0;
    cand.id              = i_job_id;
    cand.channel         = i_job_channel;
    cand.start           = i_res_start;
    cand.capture_bad     = i_res_bad;
    cand.count           = i_res_count;
    for (int rank = 0; rank < CANDIDATES; rank++) begin
      cand.cands[rank][47:32] = i_res_points[rank*16+:16];
      cand.cands[rank][31:24] = i_res_bins[rank*8+:8];
      cand.cands[rank][15:0]  = 16'd100;
    end
  end

  always_comb begin
    req                   = '0;
    req.channel           = i_req_channel;
    req.sample            = i_req_sample;
    req.phase.carr_cycles = i_req_carr_cycles;
    req.phase.carr_frac   = i_req_carr_frac;
    req.phase.carr_rate   = i_req_carr_rate;
    req.phase.epoch       = i_req_epoch;
    req.phase.chip        = i_req_chip;
    req.phase.code_frac   = i_req_code_frac;
    req.phase.code_rate   = i_req_code_rate;
    req.phase.cl_state    = i_req_cl_state;
    req.phase.cl_count    = i_req_cl_count;
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    assign o_cr_valid[lane]               = cr_valid[lane];
    assign cr_ready[lane]                 = i_cr_ready[lane];
    assign o_cr_slot[lane*SLOT_W+:SLOT_W] = cr_addr[lane].slot;
    assign o_cr_word[lane*9+:9]           = cr_addr[lane].word;
    assign cr_rvalid[lane]                = i_cr_rvalid[lane];
    assign cr_rdata[lane].pilot           = i_cr_pilot[lane*32+:32];
    assign cr_rdata[lane].data            = ~i_cr_pilot[lane*32+:32];
    assign cr_ok[lane]                    = i_cr_ok[lane];
    assign o_reload_raise[lane*SLOTS+:SLOTS] = reload_raise[lane];
    assign reload_done[lane]              = i_reload_done[lane];
    assign reload_slot[lane]              = i_reload_slot[lane*SLOT_W+:SLOT_W];
    assign reload_ok[lane]                = i_reload_ok[lane];
  end

  mls_verify #(
      .CHANNELS  (CHANNELS),
      .CODE_CHIPS(CODE_CHIPS),
      .FFT_POINTS(FFT_POINTS)
  ) u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_tick         (i_tick),
      .i_frame_cycle  (i_frame_cycle),
      .i_time         (i_time),
      .i_sample       (sample),
      .i_glb_cfg      (glb_cfg),
      .i_chan_cfg     (chan_cfg),
      .i_chan_state   (chan_state),
      .i_load_busy    (i_load_busy),
      .o_code_busy    (o_code_busy),
      .i_reg_req      (reg_req),
      .o_reg_rsp      (reg_rsp),
      .i_cand_valid   (i_cand_valid),
      .o_cand_ready   (o_cand_ready),
      .i_cand         (cand),
      .i_cand_job     (cand_job),
      .i_req_valid    (i_req_valid),
      .i_req_kind     (task_e'(i_req_kind)),
      .i_req          (req),
      .i_abort_valid  (i_abort_valid),
      .i_abort_channel(i_abort_channel),
      .i_rerun_valid  (i_rerun_valid),
      .i_rerun_channel(i_rerun_channel),
      .o_load_valid   (o_load_valid),
      .o_load         (load),
      .o_hend_valid   (o_hend_valid),
      .o_hend         (hend),
      .o_cr_valid     (cr_valid),
      .i_cr_ready     (cr_ready),
      .o_cr_addr      (cr_addr),
      .i_cr_rvalid    (cr_rvalid),
      .i_cr_rdata     (cr_rdata),
      .i_cr_ok        (cr_ok),
      .o_reload_raise (reload_raise),
      .i_reload_done  (reload_done),
      .i_reload_slot  (reload_slot),
      .i_reload_ok    (reload_ok),
      .o_event_valid  (o_event_valid),
      .i_event_ready  (i_event_ready),
      .o_event        (ev)
  );

  assign o_hend_target      = hend.target;
  assign o_hend_loaded      = hend.loaded;
  assign o_load_channel     = load.channel;
  assign o_load_kind        = load.kind;
  assign o_load_apply       = load.apply;
  assign o_load_carr_cycles = load.phase.carr_cycles;
  assign o_load_carr_frac   = load.phase.carr_frac;
  assign o_load_carr_rate   = load.phase.carr_rate;
  assign o_load_epoch       = load.phase.epoch;
  assign o_load_chip        = load.phase.chip;
  assign o_load_code_frac   = load.phase.code_frac;
  assign o_load_code_rate   = load.phase.code_rate;
  assign o_load_chip_mod33  = load.phase.chip_mod33;
  assign o_load_sec_index   = load.phase.sec_index;
  assign o_load_cm_state    = load.phase.cm_state;
  assign o_load_cl_state    = load.phase.cl_state;
  assign o_load_cl_count    = load.phase.cl_count;

  assign o_event_code       = ev.code;
  assign o_event_channel    = ev.channel;
  assign o_event_id         = ev.id;
  assign o_event_flags      = ev.flags;
  assign o_event_sample     = ev.sample;
  assign o_event_args       = ev.args;

endmodule

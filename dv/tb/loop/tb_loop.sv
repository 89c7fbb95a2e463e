// Testbench wrapper of the loop engine with the package structs split into plain ports.
module tb_loop
  import mls_pkg::*;
#(
    parameter int unsigned CHANNELS = 32
) (
    input logic        i_clk,
    input logic        i_rst_n,
    input logic [63:0] i_time,
    input logic [ 4:0] i_frame_cycle,
    input logic [31:0] i_update_delay,
    input logic [ 1:0] i_profile     [CHANNELS],
    input logic [ 1:0] i_signal      [CHANNELS],
    input logic [14:0] i_code_len    [CHANNELS],
    input logic [10:0] i_sec_len     [CHANNELS],
    input logic [14:0] i_dump_chips  [CHANNELS],
    input logic        i_auto        [CHANNELS],
    input logic [ 4:0] i_pair        [CHANNELS],

    // SETS REPLACED AT A DUMP BOUNDARY
    input  logic        i_prior_valid     [CHANNELS],
    input  logic [15:0] i_prior_sample    [CHANNELS],
    input  logic [ 1:0] i_prior_profile   [CHANNELS],
    input  logic [ 1:0] i_prior_signal    [CHANNELS],
    input  logic [14:0] i_prior_code_len  [CHANNELS],
    input  logic [10:0] i_prior_sec_len   [CHANNELS],
    input  logic [14:0] i_prior_dump_chips[CHANNELS],
    output logic        o_prior_release,
    output logic [ 4:0] o_prior_channel,

    // REGISTER BUS
    input  logic        i_reg_valid,
    input  logic        i_reg_write,
    input  logic [11:0] i_reg_addr,
    input  logic [31:0] i_reg_wdata,
    input  logic [ 3:0] i_reg_wstrb,
    output logic        o_reg_ready,
    output logic        o_reg_error,
    output logic [31:0] o_reg_rdata,

    // DUMPS
    input  logic        i_dump_valid    [LANES],
    output logic        o_dump_pop      [LANES],
    input  logic [ 4:0] i_dump_channel  [LANES],
    input  logic [63:0] i_dump_sample   [LANES],
    input  logic [31:0] i_dump_acc      [LANES][ACCS],
    input  logic        i_dump_fe_fault [LANES],
    input  logic        i_dump_parity   [LANES],
    input  logic        i_dump_reload   [LANES],
    input  logic        i_dump_saturated[LANES],
    input  logic [31:0] i_dump_ph_carr  [LANES],
    input  logic [31:0] i_dump_ph_code  [LANES],
    input  logic [14:0] i_dump_ph_chip  [LANES],
    input  logic [31:0] i_dump_ph_frac  [LANES],
    input  logic [10:0] i_dump_ph_sec   [LANES],
    input  logic        i_dump_sync     [LANES],
    input  logic        i_dump_invert   [LANES],

    // UPDATES
    output logic        o_upd_valid    [LANES],
    output logic [ 3:0] o_upd_slot     [LANES],
    output logic [63:0] o_upd_apply    [LANES],
    output logic        o_upd_set_rates[LANES],
    output logic [31:0] o_upd_carr_rate[LANES],
    output logic [31:0] o_upd_code_rate[LANES],
    output logic        o_upd_step     [LANES],
    output logic [ 7:0] o_upd_step16   [LANES],
    output logic        o_upd_load     [LANES],
    output logic [31:0] o_upd_ph_carr  [LANES],
    output logic [31:0] o_upd_ph_code  [LANES],
    output logic [13:0] o_upd_ph_chip  [LANES],
    output logic [31:0] o_upd_ph_frac  [LANES],
    output logic [15:0] o_upd_ph_epoch [LANES],
    output logic [31:0] o_upd_ph_cfrac [LANES],
    output logic [ 2:0] o_upd_state    [LANES],
    output logic        o_upd_slip     [LANES],
    output logic        o_upd_sync     [LANES],
    output logic        o_upd_invert   [LANES],
    output logic [10:0] o_upd_ph_sec   [LANES],
    input  logic        i_upd_late     [LANES],
    input  logic        i_load_refused [LANES],
    input  logic        i_load_applied [LANES],
    input  logic [ 3:0] i_late_slot    [LANES],

    // COMMANDS AND LOADS
    input logic        i_cmd_valid,
    input logic [ 4:0] i_cmd_channel,
    input logic [ 1:0] i_cmd_op,
    input logic [63:0] i_cmd_stamp,
    input logic        i_vload_valid,
    input logic [ 4:0] i_vload_channel,
    input logic [63:0] i_vload_apply,
    input logic [ 1:0] i_vload_kind,
    input logic [31:0] i_ph_carr,
    input logic [31:0] i_ph_code,
    input logic [13:0] i_ph_chip,
    input logic [31:0] i_ph_frac,
    input logic [15:0] i_ph_epoch,
    input logic [31:0] i_ph_cfrac,
    input logic        i_hend_valid,
    input logic [ 4:0] i_hend_target,
    input logic        i_hend_loaded,

    // RECORDS AND EVENTS
    output logic        o_corr_valid,
    input  logic        i_corr_ready,
    output logic [63:0] o_corr_beat    [CORR_BEATS],
    output logic        o_event_valid,
    input  logic        i_event_ready,
    output logic [ 7:0] o_event_code,
    output logic [ 7:0] o_event_channel,
    output logic [63:0] o_event_sample,
    output logic [31:0] o_event_args   [         4],

    // VERIFICATION REQUESTS
    output logic        o_vreq_valid,
    output logic [ 1:0] o_vreq_kind,
    output logic [ 4:0] o_vreq_channel,
    output logic [63:0] o_vreq_sample,
    output logic [31:0] o_vreq_carr,
    output logic [31:0] o_vreq_code,
    output logic [14:0] o_vreq_chip,
    output logic [31:0] o_vreq_frac,
    output logic        o_vabort_valid,
    output logic [ 4:0] o_vabort_channel,
    output logic        o_vrerun_valid,
    output logic [ 4:0] o_vrerun_channel,

    // STATUS
    output logic [ 2:0] o_chan_state    [CHANNELS],
    output logic [31:0] o_update_latency,

    // SECONDARY TABLE READS AND RELOADS
    output logic        o_cr_valid   [LANES],
    input  logic        i_cr_ready   [LANES],
    output logic [ 3:0] o_cr_slot    [LANES],
    output logic [ 8:0] o_cr_word    [LANES],
    input  logic        i_cr_rvalid  [LANES],
    input  logic [31:0] i_cr_pilot   [LANES],
    input  logic [31:0] i_cr_data    [LANES],
    input  logic        i_reload_done[LANES],
    input  logic [ 3:0] i_reload_slot[LANES],
    input  logic        i_reload_ok  [LANES]
);

  glb_cfg_t      glb_cfg;
  chan_cfg_t     chan_cfg   [CHANNELS];
  chan_cfg_t     prior_cfg  [CHANNELS];
  reg_req_t      reg_req;
  reg_rsp_t      reg_rsp;
  dump_t         dump       [   LANES];
  pend_update_t  upd        [   LANES];
  code_addr_t    cr_addr    [   LANES];
  logic          cr_valid   [   LANES];
  logic          cr_ready   [   LANES];
  logic          cr_rvalid  [   LANES];
  code_word_t    cr_rdata   [   LANES];
  chan_cmd_t     cmd;
  state_load_t   vload;
  chan_phase_t   phase;
  corr_rec_t     corr;
  event_t        event_out;
  chan_state_e   chan_state [CHANNELS];
  logic          vreq_valid;
  task_e         vreq_kind;
  estimate_t     vreq;
  handover_end_t hend;

  always_comb begin
    glb_cfg              = '0;
    glb_cfg.update_delay = i_update_delay;
    reg_req.valid        = i_reg_valid;
    reg_req.write        = i_reg_write;
    reg_req.addr         = i_reg_addr;
    reg_req.wdata        = i_reg_wdata;
    reg_req.wstrb        = i_reg_wstrb;
    phase                = '0;
    phase.carr_rate      = i_ph_carr;
    phase.code_rate      = i_ph_code;
    phase.chip           = i_ph_chip;
    phase.code_frac      = i_ph_frac;
    phase.epoch          = i_ph_epoch;
    phase.carr_frac      = i_ph_cfrac;
    cmd.channel          = i_cmd_channel;
    cmd.op               = chan_cmd_e'(i_cmd_op);
    cmd.stamp            = i_cmd_stamp;
    cmd.phase            = phase;
    vload.channel        = i_vload_channel;
    vload.kind           = task_e'(i_vload_kind);
    vload.apply          = i_vload_apply;
    vload.phase          = phase;
    hend.target          = i_hend_target;
    hend.loaded          = i_hend_loaded;
  end

  for (genvar c = 0; c < CHANNELS; c++) begin : g_chan
    always_comb begin
      chan_cfg[c]               = '0;
      chan_cfg[c].profile       = i_profile[c];
      chan_cfg[c].signal_type   = signal_e'(i_signal[c]);
      chan_cfg[c].code_len      = i_code_len[c];
      chan_cfg[c].sec_len       = i_sec_len[c];
      chan_cfg[c].dump_chips    = i_dump_chips[c];
      chan_cfg[c].auto_handover = i_auto[c];
      chan_cfg[c].pair          = i_pair[c];
      prior_cfg[c]              = '0;
      prior_cfg[c].profile      = i_prior_profile[c];
      prior_cfg[c].signal_type  = signal_e'(i_prior_signal[c]);
      prior_cfg[c].code_len     = i_prior_code_len[c];
      prior_cfg[c].sec_len      = i_prior_sec_len[c];
      prior_cfg[c].dump_chips   = i_prior_dump_chips[c];
    end
    assign o_chan_state[c] = chan_state[c];
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    always_comb begin
      dump[lane]                   = '0;
      dump[lane].channel           = i_dump_channel[lane];
      dump[lane].sample            = i_dump_sample[lane];
      dump[lane].fe_fault          = i_dump_fe_fault[lane];
      dump[lane].parity            = i_dump_parity[lane];
      dump[lane].reload            = i_dump_reload[lane];
      dump[lane].saturated         = i_dump_saturated[lane];
      dump[lane].phase.carr_rate   = i_dump_ph_carr[lane];
      dump[lane].phase.code_rate   = i_dump_ph_code[lane];
      dump[lane].phase.chip        = i_dump_ph_chip[lane];
      dump[lane].phase.code_frac   = i_dump_ph_frac[lane];
      dump[lane].phase.sec_index   = i_dump_ph_sec[lane];
      dump[lane].status.sync       = i_dump_sync[lane];
      dump[lane].status.sec_invert = i_dump_invert[lane];
      for (int k = 0; k < ACCS; k++) begin
        dump[lane].acc[k] = i_dump_acc[lane][k];
      end
    end
    assign cr_ready[lane]        = i_cr_ready[lane];
    assign cr_rvalid[lane]       = i_cr_rvalid[lane];
    assign cr_rdata[lane].pilot  = i_cr_pilot[lane];
    assign cr_rdata[lane].data   = i_cr_data[lane];
    assign o_cr_valid[lane]      = cr_valid[lane];
    assign o_cr_slot[lane]       = cr_addr[lane].slot;
    assign o_cr_word[lane]       = cr_addr[lane].word;
    assign o_upd_invert[lane]    = upd[lane].status.sec_invert;
    assign o_upd_ph_sec[lane]    = upd[lane].phase.sec_index;
    assign o_upd_apply[lane]     = upd[lane].apply;
    assign o_upd_set_rates[lane] = upd[lane].set_rates;
    assign o_upd_carr_rate[lane] = upd[lane].carr_rate;
    assign o_upd_code_rate[lane] = upd[lane].code_rate;
    assign o_upd_step[lane]      = upd[lane].step;
    assign o_upd_step16[lane]    = upd[lane].step_sixteenths;
    assign o_upd_load[lane]      = upd[lane].load;
    assign o_upd_ph_carr[lane]   = upd[lane].phase.carr_rate;
    assign o_upd_ph_code[lane]   = upd[lane].phase.code_rate;
    assign o_upd_ph_chip[lane]   = upd[lane].phase.chip;
    assign o_upd_ph_frac[lane]   = upd[lane].phase.code_frac;
    assign o_upd_ph_epoch[lane]  = upd[lane].phase.epoch;
    assign o_upd_ph_cfrac[lane]  = upd[lane].phase.carr_frac;
    assign o_upd_state[lane]     = upd[lane].status.state;
    assign o_upd_slip[lane]      = upd[lane].status.slip;
    assign o_upd_sync[lane]      = upd[lane].status.sync;
  end

  mls_loop #(
      .CHANNELS(CHANNELS)
  ) u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_time          (i_time),
      .i_frame_cycle   (i_frame_cycle),
      .i_glb_cfg       (glb_cfg),
      .i_chan_cfg      (chan_cfg),
      .i_prior_cfg     (prior_cfg),
      .i_prior_valid   (i_prior_valid),
      .i_prior_sample  (i_prior_sample),
      .o_prior_release (o_prior_release),
      .o_prior_channel (o_prior_channel),
      .i_reg_req       (reg_req),
      .o_reg_rsp       (reg_rsp),
      .i_dump_valid    (i_dump_valid),
      .o_dump_pop      (o_dump_pop),
      .i_dump          (dump),
      .o_upd_valid     (o_upd_valid),
      .o_upd_slot      (o_upd_slot),
      .o_upd           (upd),
      .i_upd_late      (i_upd_late),
      .i_load_refused  (i_load_refused),
      .i_load_applied  (i_load_applied),
      .i_late_slot     (i_late_slot),
      .o_cr_valid      (cr_valid),
      .i_cr_ready      (cr_ready),
      .o_cr_addr       (cr_addr),
      .i_cr_rvalid     (cr_rvalid),
      .i_cr_rdata      (cr_rdata),
      .i_reload_done   (i_reload_done),
      .i_reload_slot   (i_reload_slot),
      .i_reload_ok     (i_reload_ok),
      .i_cmd_valid     (i_cmd_valid),
      .i_cmd           (cmd),
      .o_vreq_valid    (vreq_valid),
      .o_vreq_kind     (vreq_kind),
      .o_vreq          (vreq),
      .o_vabort_valid  (o_vabort_valid),
      .o_vabort_channel(o_vabort_channel),
      .o_vrerun_valid  (o_vrerun_valid),
      .o_vrerun_channel(o_vrerun_channel),
      .i_vload_valid   (i_vload_valid),
      .i_vload         (vload),
      .i_hend_valid    (i_hend_valid),
      .i_hend          (hend),
      .o_corr_valid    (o_corr_valid),
      .i_corr_ready    (i_corr_ready),
      .o_corr          (corr),
      .o_event_valid   (o_event_valid),
      .i_event_ready   (i_event_ready),
      .o_event         (event_out),
      .o_chan_state    (chan_state),
      .o_update_latency(o_update_latency)
  );

  assign o_reg_ready = reg_rsp.ready;
  assign o_reg_error = reg_rsp.error;
  assign o_reg_rdata = reg_rsp.rdata;
  assign o_event_code = event_out.code;
  assign o_event_channel = event_out.channel;
  assign o_event_sample = event_out.sample;
  assign o_vreq_valid = vreq_valid;
  assign o_vreq_kind = vreq_kind;
  assign o_vreq_channel = vreq.channel;
  assign o_vreq_sample = vreq.sample;
  assign o_vreq_carr = vreq.phase.carr_rate;
  assign o_vreq_code = vreq.phase.code_rate;
  assign o_vreq_chip = vreq.phase.chip;
  assign o_vreq_frac = vreq.phase.code_frac;

  for (genvar k = 0; k < CORR_BEATS; k++) begin : g_beat
    assign o_corr_beat[k] = corr[k];
  end

  for (genvar k = 0; k < 4; k++) begin : g_arg
    assign o_event_args[k] = event_out.args[k];
  end

endmodule

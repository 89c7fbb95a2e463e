// Unit test wrapper around both front-end ports and the time base.
module mls_fe_tb
  import mls_pkg::*;
#(
    parameter int unsigned SAMPLE_WIDTH = 4,
    parameter int unsigned CHANNELS = 8
) (
    // CLOCKS AND RESETS
    input logic i_clk,
    input logic i_rst_n,
    input logic i_l1_clk,
    input logic i_l1_rst_n,
    input logic i_l2_clk,
    input logic i_l2_rst_n,

    // SAMPLES
    input logic                    i_l1_valid,
    input logic [SAMPLE_WIDTH-1:0] i_l1_i,
    input logic [SAMPLE_WIDTH-1:0] i_l1_q,
    input logic                    i_l2_valid,
    input logic [SAMPLE_WIDTH-1:0] i_l2_i,
    input logic [SAMPLE_WIDTH-1:0] i_l2_q,

    // SETTINGS
    input logic [ 1:0] i_band_enable,
    input logic [ 1:0] i_band_format,
    input logic        i_snap_enable,
    input logic [63:0] i_snap_epoch,
    input logic [31:0] i_snap_period,

    // CONDITIONING SETTINGS, as the register block passes them on
    input logic [1:0][  HIST_LEN_W-1:0] i_hist_len,
    input logic [1:0]                   i_hist_restart,
    input logic [1:0]                   i_hist_release,
    input logic [1:0][  HIST_SEL_W-1:0] i_hist_sel,
    input logic [1:0]                   i_blank_enable,
    input logic [1:0][     LEVEL_W-1:0] i_blank_level,
    input logic [1:0][BLANK_HOLD_W-1:0] i_blank_hold,

    // LANE SNAPSHOT WRITES
    input logic [ 1:0] i_snap_wr_valid,
    input logic [ 9:0] i_snap_channel,   // five bits per lane
    input logic [ 5:0] i_snap_state,     // three bits per lane
    input logic [ 9:0] i_snap_flags,     // five bits per lane
    input logic [63:0] i_snap_value,     // 32 bits per lane

    // STREAM
    output logic               o_tick,
    output logic [FRAME_W-1:0] o_frame_cycle,
    output logic [       21:0] o_sample,
    output logic [       63:0] o_time,
    output logic               o_snap,
    output logic [        1:0] o_primed,
    output logic [        1:0] o_band_slip,
    output logic [        1:0] o_down,
    output logic [        9:0] o_fill,         // five bits per band

    // COUNTS
    output logic [ 63:0] o_slip_count,
    output logic [ 63:0] o_sample_count,
    output logic [ 63:0] o_sat_count,
    output logic [ 63:0] o_gap_count,
    output logic [127:0] o_gap_end,
    output logic [ 31:0] o_snap_drops,

    // HISTOGRAM AND BLANKING
    output logic [1:0][HIST_LEN_W-1:0] o_hist_data,
    output logic [1:0]                 o_hist_ready,
    output logic [1:0][           7:0] o_hist_missed,
    output logic [1:0][          63:0] o_hist_start,
    output logic [1:0]                 o_hist_loaded,
    output logic [1:0][          31:0] o_blanked_count,

    // RECORDS AND EVENTS
    output logic         o_meas_valid,
    input  logic         i_meas_ready,
    output logic [511:0] o_meas,
    output logic         o_event_valid,
    input  logic         i_event_ready,
    output logic [  7:0] o_event_code,
    output logic [ 63:0] o_event_sample,
    output logic [127:0] o_event_args,
    output logic [ 23:0] o_event_head
);

  glb_cfg_t                      glb_cfg;
  logic         [           4:0] fe_fill        [    2];
  band_sample_t                  fe_sample      [    2];
  logic                          fe_overflow    [    2];
  logic                          fe_down        [    2];
  logic                          fe_pop         [    2];
  logic         [          31:0] fe_sample_count[    2];
  logic         [          31:0] fe_sat_count   [    2];
  logic         [          31:0] fe_gap_count   [    2];
  logic         [          31:0] slip_count     [    2];
  stime_t                        gap_end        [    2];
  logic                          band_slip      [    2];
  logic                          snap_wr_valid  [LANES];
  snap_t                         snap_wr        [LANES];
  sample_pair_t                  sample;
  meas_rec_t                     meas;
  event_t                        event_rec;
  fe_cfg_t                       fe_cfg         [    2];
  logic                          frame_last;
  logic         [HIST_LEN_W-1:0] hist_data      [    2];
  logic                          hist_ready     [    2];
  logic         [           7:0] hist_missed    [    2];
  stime_t                        hist_start     [    2];
  logic                          hist_loaded    [    2];
  logic         [          31:0] blanked_count  [    2];

  always_comb begin
    glb_cfg             = '0;
    glb_cfg.band_enable = i_band_enable;
    glb_cfg.band_format = i_band_format;
    glb_cfg.snap_enable = i_snap_enable;
    glb_cfg.snap_epoch  = i_snap_epoch;
    glb_cfg.snap_period = i_snap_period;
  end

  assign frame_last = (o_frame_cycle == FRAME_W'(FRAME_CYCLES - 1));

  for (genvar band = 0; band < 2; band++) begin : g_band
    always_comb begin
      fe_cfg[band]              = '0;
      fe_cfg[band].hist_len     = i_hist_len[band];
      fe_cfg[band].hist_restart = i_hist_restart[band];
      fe_cfg[band].hist_release = i_hist_release[band];
      fe_cfg[band].hist_sel     = i_hist_sel[band];
      fe_cfg[band].blank_enable = i_blank_enable[band];
      fe_cfg[band].blank_level  = i_blank_level[band];
      fe_cfg[band].blank_hold   = i_blank_hold[band];
    end

    assign o_hist_data[band]     = hist_data[band];
    assign o_hist_ready[band]    = hist_ready[band];
    assign o_hist_missed[band]   = hist_missed[band];
    assign o_hist_start[band]    = hist_start[band];
    assign o_hist_loaded[band]   = hist_loaded[band];
    assign o_blanked_count[band] = blanked_count[band];
  end

  // LANE MODEL
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic [31:0] value;
    logic [ 4:0] flags;

    assign value                           = i_snap_value[32*lane+:32];
    assign flags                           = i_snap_flags[5*lane+:5];
    assign snap_wr_valid[lane]             = i_snap_wr_valid[lane];
    assign snap_wr[lane].channel           = i_snap_channel[5*lane+:5];
    assign snap_wr[lane].epoch             = value[15:0] ^ 16'h5A5A;
    assign snap_wr[lane].chip              = value[29:16];
    assign snap_wr[lane].chip_frac         = value[31:16];
    assign snap_wr[lane].carr_cycles       = value ^ 32'hDEAD_0000;
    assign snap_wr[lane].carr_frac         = value[15:0];
    assign snap_wr[lane].carr_rate         = value + 32'd7;
    assign snap_wr[lane].code_rate         = ~value;
    assign snap_wr[lane].status.state      = chan_state_e'(i_snap_state[3*lane+:3]);
    assign snap_wr[lane].status.slip       = flags[0];
    assign snap_wr[lane].status.sync       = flags[1];
    assign snap_wr[lane].status.sec_invert = 1'b0;
    assign snap_wr[lane].last_dump_bad     = flags[2];
    assign snap_wr[lane].discontinuous     = flags[3];
    assign snap_wr[lane].band_slip         = flags[4];
  end

  // FRONT-END PORTS
  mls_fe_port #(
      .SAMPLE_WIDTH(SAMPLE_WIDTH)
  ) u_fe_l1 (
      .i_fe_clk       (i_l1_clk),
      .i_fe_rst_n     (i_l1_rst_n),
      .i_valid        (i_l1_valid),
      .i_i            (i_l1_i),
      .i_q            (i_l1_q),
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_enable       (glb_cfg.band_enable[0]),
      .i_format       (glb_cfg.band_format[0]),
      .i_pop          (fe_pop[0]),
      .i_frame_last   (frame_last),
      .i_time         (o_time),
      .i_cfg          (fe_cfg[0]),
      .o_sample       (fe_sample[0]),
      .o_fill         (fe_fill[0]),
      .o_overflow     (fe_overflow[0]),
      .o_down         (fe_down[0]),
      .o_sample_count (fe_sample_count[0]),
      .o_sat_count    (fe_sat_count[0]),
      .o_gap_count    (fe_gap_count[0]),
      .o_hist_data    (hist_data[0]),
      .o_hist_ready   (hist_ready[0]),
      .o_hist_missed  (hist_missed[0]),
      .o_hist_start   (hist_start[0]),
      .o_hist_loaded  (hist_loaded[0]),
      .o_blanked_count(blanked_count[0])
  );

  mls_fe_port #(
      .SAMPLE_WIDTH(SAMPLE_WIDTH)
  ) u_fe_l2 (
      .i_fe_clk       (i_l2_clk),
      .i_fe_rst_n     (i_l2_rst_n),
      .i_valid        (i_l2_valid),
      .i_i            (i_l2_i),
      .i_q            (i_l2_q),
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_enable       (glb_cfg.band_enable[1]),
      .i_format       (glb_cfg.band_format[1]),
      .i_pop          (fe_pop[1]),
      .i_frame_last   (frame_last),
      .i_time         (o_time),
      .i_cfg          (fe_cfg[1]),
      .o_sample       (fe_sample[1]),
      .o_fill         (fe_fill[1]),
      .o_overflow     (fe_overflow[1]),
      .o_down         (fe_down[1]),
      .o_sample_count (fe_sample_count[1]),
      .o_sat_count    (fe_sat_count[1]),
      .o_gap_count    (fe_gap_count[1]),
      .o_hist_data    (hist_data[1]),
      .o_hist_ready   (hist_ready[1]),
      .o_hist_missed  (hist_missed[1]),
      .o_hist_start   (hist_start[1]),
      .o_hist_loaded  (hist_loaded[1]),
      .o_blanked_count(blanked_count[1])
  );

  // TIME BASE
  mls_timebase #(
      .CHANNELS(CHANNELS)
  ) u_timebase (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_glb_cfg      (glb_cfg),
      .i_fe_fill      (fe_fill),
      .i_fe_sample    (fe_sample),
      .i_fe_overflow  (fe_overflow),
      .i_fe_down      (fe_down),
      .o_fe_pop       (fe_pop),
      .o_tick         (o_tick),
      .o_frame_cycle  (o_frame_cycle),
      .o_sample       (sample),
      .o_time         (o_time),
      .o_snap         (o_snap),
      .i_snap_wr_valid(snap_wr_valid),
      .i_snap_wr      (snap_wr),
      .o_meas_valid   (o_meas_valid),
      .i_meas_ready   (i_meas_ready),
      .o_meas         (meas),
      .o_event_valid  (o_event_valid),
      .i_event_ready  (i_event_ready),
      .o_event        (event_rec),
      .o_slip_count   (slip_count),
      .o_primed       (o_primed),
      .o_gap_end      (gap_end),
      .o_band_slip    (band_slip),
      .o_snap_drops   (o_snap_drops)
  );

  // FLATTENED OUTPUTS
  assign o_sample = {
    sample.l2.bad, sample.l2.q, sample.l2.i, sample.l1.bad, sample.l1.q, sample.l1.i
  };
  assign o_band_slip = {band_slip[1], band_slip[0]};
  assign o_down = {fe_down[1], fe_down[0]};
  assign o_fill = {fe_fill[1], fe_fill[0]};
  assign o_slip_count = {slip_count[1], slip_count[0]};
  assign o_sample_count = {fe_sample_count[1], fe_sample_count[0]};
  assign o_sat_count = {fe_sat_count[1], fe_sat_count[0]};
  assign o_gap_count = {fe_gap_count[1], fe_gap_count[0]};
  assign o_gap_end = {gap_end[1], gap_end[0]};
  assign o_meas = meas;
  assign o_event_code = event_rec.code;
  assign o_event_sample = event_rec.sample;
  assign o_event_args = event_rec.args;
  assign o_event_head = {event_rec.channel, event_rec.id, event_rec.flags};

endmodule

// Test wrapper joining the register block and the DMA as the top level does.
module tb_host
  import mls_pkg::*;
  import mls_axi_pkg::*;
#(
    parameter int unsigned CHANNELS = 4,
    parameter int unsigned CODE_CHIPS = 1023,
    parameter int unsigned FFT_POINTS = 4096,
    localparam int unsigned LANE_CHANNELS = CHANNELS / LANES
) (
    input logic        i_clk,
    input logic        i_rst_n,
    input logic [63:0] i_time,

    // AXI4-LITE SLAVE
    input  logic        i_s_awvalid,
    output logic        o_s_awready,
    input  logic [15:0] i_s_awaddr,
    input  logic        i_s_wvalid,
    output logic        o_s_wready,
    input  logic [31:0] i_s_wdata,
    input  logic [ 3:0] i_s_wstrb,
    output logic        o_s_bvalid,
    input  logic        i_s_bready,
    output logic [ 1:0] o_s_bresp,
    input  logic        i_s_arvalid,
    output logic        o_s_arready,
    input  logic [15:0] i_s_araddr,
    output logic        o_s_rvalid,
    input  logic        i_s_rready,
    output logic [31:0] o_s_rdata,
    output logic [ 1:0] o_s_rresp,

    // AXI4 MASTER
    output logic        o_m_awvalid,
    input  logic        i_m_awready,
    output logic [ 3:0] o_m_awid,
    output logic [39:0] o_m_awaddr,
    output logic [ 7:0] o_m_awlen,
    output logic [ 2:0] o_m_awsize,
    output logic [ 1:0] o_m_awburst,
    output logic [ 3:0] o_m_awcache,
    output logic [ 2:0] o_m_awprot,
    output logic        o_m_wvalid,
    input  logic        i_m_wready,
    output logic [63:0] o_m_wdata,
    output logic [ 7:0] o_m_wstrb,
    output logic        o_m_wlast,
    input  logic        i_m_bvalid,
    output logic        o_m_bready,
    input  logic [ 3:0] i_m_bid,
    input  logic [ 1:0] i_m_bresp,
    output logic        o_m_arvalid,
    input  logic        i_m_arready,
    output logic [ 3:0] o_m_arid,
    output logic [39:0] o_m_araddr,
    output logic [ 7:0] o_m_arlen,
    output logic [ 2:0] o_m_arsize,
    output logic [ 1:0] o_m_arburst,
    output logic [ 3:0] o_m_arcache,
    output logic [ 2:0] o_m_arprot,
    input  logic        i_m_rvalid,
    output logic        o_m_rready,
    input  logic [ 3:0] i_m_rid,
    input  logic [63:0] i_m_rdata,
    input  logic [ 1:0] i_m_rresp,
    input  logic        i_m_rlast,
    output logic        o_irq,

    // CHANNELS
    input  logic [            LANES-1:0]                        i_bnd_valid,
    input  logic [            LANES-1:0][                  3:0] i_bnd_slot,
    input  logic [            LANES-1:0][                 63:0] i_bnd_sample,
    input  logic [         CHANNELS-1:0][                  2:0] i_chan_state,
    input  logic [         CHANNELS-1:0]                        i_code_busy,        // FFT engine
    output logic [         CHANNELS-1:0]                        o_queue_code_busy,
    output logic [         CHANNELS-1:0]                        o_load_busy,
    output logic [         CHANNELS-1:0][$bits(chan_cfg_t)-1:0] o_chan_cfg,
    output logic [         CHANNELS-1:0]                        o_code_change,
    output logic                                                o_cmd_valid,
    output logic [$bits(chan_cmd_t)-1:0]                        o_cmd,
    input  logic                                                i_prior_release,
    input  logic [                  4:0]                        i_prior_channel,
    output logic [         CHANNELS-1:0][$bits(chan_cfg_t)-1:0] o_prior_cfg,
    output logic [         CHANNELS-1:0]                        o_prior_valid,
    output logic [         CHANNELS-1:0][                 31:0] o_prior_sample,

    // CODE MEMORY PORTS
    output logic [LANES-1:0]       o_cw_valid,
    input  logic [LANES-1:0]       i_cw_ready,
    output logic [LANES-1:0][12:0] o_cw_addr,
    output logic [LANES-1:0][63:0] o_cw_data,
    output logic [LANES-1:0]       o_cw_corrupt,
    input  logic [LANES-1:0][15:0] i_reload_req,
    output logic [LANES-1:0]       o_reload_done,
    output logic [LANES-1:0][ 3:0] o_reload_slot,
    output logic [LANES-1:0]       o_reload_ok,

    // ACQUISITION
    output logic                        o_job_valid,
    input  logic                        i_job_ready,
    output logic [$bits(acq_job_t)-1:0] o_job,
    output logic                        o_fft_abort,

    // RECORD SOURCES
    input  logic                           i_meas_valid,
    output logic                           o_meas_ready,
    input  logic [                  511:0] i_meas,
    input  logic                           i_corr_valid,
    output logic                           o_corr_ready,
    input  logic [                 1023:0] i_corr,
    input  logic                           i_acq_valid,
    output logic                           o_acq_ready,
    input  logic [$bits(acq_result_t)-1:0] i_acq,
    input  logic                           i_loop_ev_valid,
    output logic                           o_loop_ev_ready,
    input  logic [     $bits(event_t)-1:0] i_loop_ev,
    input  logic                           i_ver_ev_valid,
    output logic                           o_ver_ev_ready,
    input  logic [     $bits(event_t)-1:0] i_ver_ev,
    input  logic                           i_tb_ev_valid,
    output logic                           o_tb_ev_ready,
    input  logic [     $bits(event_t)-1:0] i_tb_ev,

    // FRONT END
    input logic [ 1:0] i_fe_down,
    input logic [31:0] i_slip_count,

    // FRONT-END CONDITIONING
    output logic [1:0][$bits(fe_cfg_t)-1:0] o_fe_cfg,
    input  logic [1:0][     HIST_LEN_W-1:0] i_hist_data,
    input  logic [1:0]                      i_hist_ready,
    input  logic [1:0][                7:0] i_hist_missed,
    input  logic [1:0][               63:0] i_hist_start,
    input  logic [1:0]                      i_hist_loaded,
    input  logic [1:0][               31:0] i_blanked_count
);

  localparam int unsigned VER_DELAY = 3;

  chan_cfg_t                    chan_cfg        [CHANNELS];
  chan_cfg_t                    prior_cfg       [CHANNELS];
  logic                         code_change     [CHANNELS];
  logic                         prior_valid     [CHANNELS];
  logic        [          15:0] prior_sample    [CHANNELS];
  chan_state_e                  chan_state      [CHANNELS];
  glb_cfg_t                     glb_cfg;
  chan_cmd_t                    cmd;
  acq_job_t                     job;
  logic                         bnd_valid       [   LANES];
  logic        [    SLOT_W-1:0] bnd_slot        [   LANES];
  stime_t                       bnd_sample      [   LANES];
  logic        [     SLOTS-1:0] reload_req      [   LANES];
  logic                         cw_valid        [   LANES];
  logic                         cw_ready        [   LANES];
  code_addr_t                   cw_addr         [   LANES];
  code_word_t                   cw_data         [   LANES];
  logic                         cw_corrupt      [   LANES];
  logic                         reload_done     [   LANES];
  logic        [    SLOT_W-1:0] reload_slot     [   LANES];
  logic                         reload_ok       [   LANES];
  logic        [          31:0] fe_count        [       2];
  logic        [          31:0] slip_count      [       2];
  logic                         fe_down         [       2];
  stime_t                       gap_end         [       2];
  fe_cfg_t                      fe_cfg          [       2];
  logic        [HIST_LEN_W-1:0] hist_data       [       2];
  logic                         hist_ready      [       2];
  logic        [           7:0] hist_missed     [       2];
  stime_t                       hist_start      [       2];
  logic                         hist_loaded     [       2];
  logic        [          31:0] blanked_count   [       2];
  event_t                       loop_ev_view;
  event_t                       ver_ev_view;
  reg_req_t                     loop_req;
  reg_rsp_t                     loop_rsp;
  reg_req_t                     ver_req;
  reg_rsp_t                     ver_rsp;
  reg_req_t                     dma_req;
  reg_rsp_t                     dma_rsp;
  logic        [           7:0] dma_irq;
  logic        [           7:0] dma_err;
  logic        [ VER_DELAY-1:0] ver_pipe_r;
  reg_req_t                     ver_held_r;
  logic        [  CHANNELS-1:0] queue_code_busy;
  logic        [  CHANNELS-1:0] code_busy;

  // PORT ADAPTERS
  for (genvar c = 0; c < CHANNELS; c++) begin : g_chan
    assign chan_state[c] = chan_state_e'(i_chan_state[c]);
    assign o_chan_cfg[c] = chan_cfg[c];
    assign o_code_change[c] = code_change[c];
    assign o_prior_cfg[c] = prior_cfg[c];
    assign o_prior_valid[c] = prior_valid[c];
    assign o_prior_sample[c] = 32'(prior_sample[c]);
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    assign bnd_valid[lane]     = i_bnd_valid[lane];
    assign bnd_slot[lane]      = i_bnd_slot[lane];
    assign bnd_sample[lane]    = i_bnd_sample[lane];
    assign reload_req[lane]    = i_reload_req[lane];
    assign cw_ready[lane]      = i_cw_ready[lane];
    assign o_cw_valid[lane]    = cw_valid[lane];
    assign o_cw_addr[lane]     = cw_addr[lane];
    assign o_cw_data[lane]     = cw_data[lane];
    assign o_cw_corrupt[lane]  = cw_corrupt[lane];
    assign o_reload_done[lane] = reload_done[lane];
    assign o_reload_slot[lane] = reload_slot[lane];
    assign o_reload_ok[lane]   = reload_ok[lane];
  end

  assign fe_count[0]   = '0;
  assign fe_count[1]   = '0;
  assign slip_count[0] = i_slip_count;
  assign slip_count[1] = '0;
  assign fe_down[0]    = i_fe_down[0];
  assign fe_down[1]    = i_fe_down[1];
  assign gap_end[0]    = '0;
  assign gap_end[1]    = '0;
  assign loop_ev_view  = event_t'(i_loop_ev);
  assign ver_ev_view   = event_t'(i_ver_ev);

  for (genvar band = 0; band < 2; band++) begin : g_band
    assign o_fe_cfg[band]      = fe_cfg[band];
    assign hist_data[band]     = i_hist_data[band];
    assign hist_ready[band]    = i_hist_ready[band];
    assign hist_missed[band]   = i_hist_missed[band];
    assign hist_start[band]    = i_hist_start[band];
    assign hist_loaded[band]   = i_hist_loaded[band];
    assign blanked_count[band] = i_blanked_count[band];
  end
  assign o_cmd             = cmd;
  assign o_job             = job;

  // CODE IN USE
  // A load is refused while a queued job or the running search needs the channel's code.
  assign code_busy         = i_code_busy | queue_code_busy;
  assign o_queue_code_busy = queue_code_busy;

  // UNIT WINDOWS
  // The loop window never answers, which exercises the time-out. The verification window
  // answers after VER_DELAY cycles with its offset in the read data.
  assign loop_rsp          = '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ver_pipe_r <= '0;
    end else begin
      ver_pipe_r <= {ver_pipe_r[VER_DELAY-2:0], ver_req.valid};
    end
    if (ver_req.valid) begin
      ver_held_r <= ver_req;
    end
  end

  always_comb begin
    ver_rsp       = '0;
    ver_rsp.ready = ver_pipe_r[VER_DELAY-1];
    ver_rsp.error = ver_held_r.write && (ver_held_r.wdata == 32'hDEAD_0000);
    ver_rsp.rdata = ver_held_r.write ? '0 : {20'hC0DE5, ver_held_r.addr};
  end

  mls_regs #(
      .FFT_POINTS  (FFT_POINTS),
      .CHANNELS    (CHANNELS),
      .SAMPLE_WIDTH(4),
      .CODE_CHIPS  (CODE_CHIPS),
      .ACC_WIDTH   (28)
  ) u_regs (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_s_awvalid      (i_s_awvalid),
      .o_s_awready      (o_s_awready),
      .i_s_awaddr       (i_s_awaddr),
      .i_s_awprot       (3'd0),
      .i_s_wvalid       (i_s_wvalid),
      .o_s_wready       (o_s_wready),
      .i_s_wdata        (i_s_wdata),
      .i_s_wstrb        (i_s_wstrb),
      .o_s_bvalid       (o_s_bvalid),
      .i_s_bready       (i_s_bready),
      .o_s_bresp        (o_s_bresp),
      .i_s_arvalid      (i_s_arvalid),
      .o_s_arready      (o_s_arready),
      .i_s_araddr       (i_s_araddr),
      .i_s_arprot       (3'd0),
      .o_s_rvalid       (o_s_rvalid),
      .i_s_rready       (i_s_rready),
      .o_s_rdata        (o_s_rdata),
      .o_s_rresp        (o_s_rresp),
      .i_time           (i_time),
      .o_glb_cfg        (glb_cfg),
      .o_chan_cfg       (chan_cfg),
      .o_code_change    (code_change),
      .i_boundary_valid (bnd_valid),
      .i_boundary_slot  (bnd_slot),
      .i_boundary_sample(bnd_sample),
      .i_chan_state     (chan_state),
      .o_cmd_valid      (o_cmd_valid),
      .o_cmd            (cmd),
      .i_prior_release  (i_prior_release),
      .i_prior_channel  (i_prior_channel),
      .o_prior_cfg      (prior_cfg),
      .o_prior_valid    (prior_valid),
      .o_prior_sample   (prior_sample),
      .o_job_valid      (o_job_valid),
      .i_job_ready      (i_job_ready),
      .o_job            (job),
      .o_fft_abort      (o_fft_abort),
      .o_queue_code_busy(queue_code_busy),
      .i_fft_busy       (1'b0),
      .i_bin_cycles     (32'd0),
      .i_search_cycles  (32'd0),
      .i_update_latency (32'd0),
      .i_fe_sample_count(fe_count),
      .i_fe_sat_count   (fe_count),
      .i_fe_gap_count   (fe_count),
      .i_fe_down        (fe_down),
      .i_slip_count     (slip_count),
      .i_primed         (2'b00),
      .i_gap_end        (gap_end),
      .i_snap_drops     (32'd0),
      .o_fe_cfg         (fe_cfg),
      .i_hist_data      (hist_data),
      .i_hist_ready     (hist_ready),
      .i_hist_missed    (hist_missed),
      .i_hist_start     (hist_start),
      .i_hist_loaded    (hist_loaded),
      .i_blanked_count  (blanked_count),
      .i_acq_done       (i_acq_valid && o_acq_ready),
      .i_loop_ev_valid  (i_loop_ev_valid),
      .i_loop_ev_code   (loop_ev_view.code),
      .i_ver_ev_taken   (i_ver_ev_valid && o_ver_ev_ready),
      .i_ver_ev_code    (ver_ev_view.code),
      .i_dma_irq        (dma_irq),
      .i_dma_err        (dma_err),
      .o_loop_reg_req   (loop_req),
      .i_loop_reg_rsp   (loop_rsp),
      .o_ver_reg_req    (ver_req),
      .i_ver_reg_rsp    (ver_rsp),
      .o_dma_reg_req    (dma_req),
      .i_dma_reg_rsp    (dma_rsp),
      .o_irq            (o_irq)
  );

  mls_dma #(
      .CHANNELS  (CHANNELS),
      .CODE_CHIPS(CODE_CHIPS)
  ) u_dma (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_time         (i_time),
      .i_reg_req      (dma_req),
      .o_reg_rsp      (dma_rsp),
      .i_chan_cfg     (chan_cfg),
      .i_chan_state   (chan_state),
      .i_code_busy    (code_busy),
      .o_load_busy    (o_load_busy),
      .o_cw_valid     (cw_valid),
      .i_cw_ready     (cw_ready),
      .o_cw_addr      (cw_addr),
      .o_cw_data      (cw_data),
      .o_cw_corrupt   (cw_corrupt),
      .i_reload_req   (reload_req),
      .o_reload_done  (reload_done),
      .o_reload_slot  (reload_slot),
      .o_reload_ok    (reload_ok),
      .i_meas_valid   (i_meas_valid),
      .o_meas_ready   (o_meas_ready),
      .i_meas         (i_meas),
      .i_corr_valid   (i_corr_valid),
      .o_corr_ready   (o_corr_ready),
      .i_corr         (i_corr),
      .i_acq_valid    (i_acq_valid),
      .o_acq_ready    (o_acq_ready),
      .i_acq          (i_acq),
      .i_loop_ev_valid(i_loop_ev_valid),
      .o_loop_ev_ready(o_loop_ev_ready),
      .i_loop_ev      (i_loop_ev),
      .i_ver_ev_valid (i_ver_ev_valid),
      .o_ver_ev_ready (o_ver_ev_ready),
      .i_ver_ev       (i_ver_ev),
      .i_tb_ev_valid  (i_tb_ev_valid),
      .o_tb_ev_ready  (o_tb_ev_ready),
      .i_tb_ev        (i_tb_ev),
      .o_irq_flags    (dma_irq),
      .o_err_flags    (dma_err),
      .o_m_awvalid    (o_m_awvalid),
      .i_m_awready    (i_m_awready),
      .o_m_awid       (o_m_awid),
      .o_m_awaddr     (o_m_awaddr),
      .o_m_awlen      (o_m_awlen),
      .o_m_awsize     (o_m_awsize),
      .o_m_awburst    (o_m_awburst),
      .o_m_awcache    (o_m_awcache),
      .o_m_awprot     (o_m_awprot),
      .o_m_wvalid     (o_m_wvalid),
      .i_m_wready     (i_m_wready),
      .o_m_wdata      (o_m_wdata),
      .o_m_wstrb      (o_m_wstrb),
      .o_m_wlast      (o_m_wlast),
      .i_m_bvalid     (i_m_bvalid),
      .o_m_bready     (o_m_bready),
      .i_m_bid        (i_m_bid),
      .i_m_bresp      (i_m_bresp),
      .o_m_arvalid    (o_m_arvalid),
      .i_m_arready    (i_m_arready),
      .o_m_arid       (o_m_arid),
      .o_m_araddr     (o_m_araddr),
      .o_m_arlen      (o_m_arlen),
      .o_m_arsize     (o_m_arsize),
      .o_m_arburst    (o_m_arburst),
      .o_m_arcache    (o_m_arcache),
      .o_m_arprot     (o_m_arprot),
      .i_m_rvalid     (i_m_rvalid),
      .o_m_rready     (o_m_rready),
      .i_m_rid        (i_m_rid),
      .i_m_rdata      (i_m_rdata),
      .i_m_rresp      (i_m_rresp),
      .i_m_rlast      (i_m_rlast)
  );

  logic unused;
  assign unused = ^{glb_cfg, loop_req, LANE_CHANNELS, ver_held_r.valid, ver_held_r.wstrb};

endmodule

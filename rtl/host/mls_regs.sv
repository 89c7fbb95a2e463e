// Register block with the global, front-end, acquisition and channel windows and the unit forwarding.
module mls_regs
  import mls_pkg::*;
  import mls_axi_pkg::*;
  import mls_host_pkg::*;
#(
    parameter int unsigned FFT_POINTS = 65536,
    parameter int unsigned CHANNELS = 32,
    parameter int unsigned SAMPLE_WIDTH = 4,
    parameter int unsigned CODE_CHIPS = 10230,
    parameter int unsigned ACC_WIDTH = 28
) (
    input logic i_clk,
    input logic i_rst_n,

    // AXI4-LITE SLAVE
    input  logic                   i_s_awvalid,
    output logic                   o_s_awready,
    input  logic [LITE_ADDR_W-1:0] i_s_awaddr,
    input  logic [            2:0] i_s_awprot,
    input  logic                   i_s_wvalid,
    output logic                   o_s_wready,
    input  logic [           31:0] i_s_wdata,
    input  logic [            3:0] i_s_wstrb,
    output logic                   o_s_bvalid,
    input  logic                   i_s_bready,
    output logic [            1:0] o_s_bresp,
    input  logic                   i_s_arvalid,
    output logic                   o_s_arready,
    input  logic [LITE_ADDR_W-1:0] i_s_araddr,
    input  logic [            2:0] i_s_arprot,
    output logic                   o_s_rvalid,
    input  logic                   i_s_rready,
    output logic [           31:0] o_s_rdata,
    output logic [            1:0] o_s_rresp,

    // TIME AND CONFIGURATION
    input  stime_t    i_time,
    output glb_cfg_t  o_glb_cfg,
    output chan_cfg_t o_chan_cfg[CHANNELS],
    output logic      o_code_change[CHANNELS],

    // CHANNELS
    input  logic                           i_boundary_valid [   LANES],
    input  logic        [      SLOT_W-1:0] i_boundary_slot  [   LANES],
    input  stime_t                         i_boundary_sample[   LANES],
    input  chan_state_e                    i_chan_state     [CHANNELS],
    output logic                           o_cmd_valid,
    output chan_cmd_t                      o_cmd,
    input  logic                           i_prior_release,
    input  chan_t                          i_prior_channel,
    output chan_cfg_t                      o_prior_cfg      [CHANNELS],
    output logic                           o_prior_valid    [CHANNELS],
    output logic        [SET_SAMPLE_W-1:0] o_prior_sample   [CHANNELS],

    // ACQUISITION
    output logic                    o_job_valid,
    input  logic                    i_job_ready,
    output acq_job_t                o_job,
    output logic                    o_fft_abort,
    output logic     [CHANNELS-1:0] o_queue_code_busy,
    input  logic                    i_fft_busy,
    input  logic     [        31:0] i_bin_cycles,
    input  logic     [        31:0] i_search_cycles,
    input  logic     [        31:0] i_update_latency,

    // FRONT END AND TIME BASE
    input  logic    [          31:0] i_fe_sample_count[2],
    input  logic    [          31:0] i_fe_sat_count   [2],
    input  logic    [          31:0] i_fe_gap_count   [2],
    input  logic                     i_fe_down        [2],
    input  logic    [          31:0] i_slip_count     [2],
    input  logic    [           1:0] i_primed,
    input  stime_t                   i_gap_end        [2],
    input  logic    [          31:0] i_snap_drops,
    output fe_cfg_t                  o_fe_cfg         [2],
    input  logic    [HIST_LEN_W-1:0] i_hist_data      [2],
    input  logic                     i_hist_ready     [2],
    input  logic    [           7:0] i_hist_missed    [2],
    input  stime_t                   i_hist_start     [2],
    input  logic                     i_hist_loaded    [2],
    input  logic    [          31:0] i_blanked_count  [2],

    // INTERRUPT SOURCES
    input logic        i_acq_done,
    input logic        i_loop_ev_valid,
    input event_code_e i_loop_ev_code,
    input logic        i_ver_ev_taken,
    input event_code_e i_ver_ev_code,

    // DMA FLAGS
    input logic [7:0] i_dma_irq,
    input logic [7:0] i_dma_err,

    // UNIT WINDOWS
    output reg_req_t o_loop_reg_req,
    input  reg_rsp_t i_loop_reg_rsp,
    output reg_req_t o_ver_reg_req,
    input  reg_rsp_t i_ver_reg_rsp,
    output reg_req_t o_dma_reg_req,
    input  reg_rsp_t i_dma_reg_rsp,

    // INTERRUPT
    output logic o_irq
);

  localparam int unsigned IRQ_BITS = 16;
  localparam int unsigned ERR_BITS = 8;
  localparam int unsigned FWD_TIMEOUT = 64;
  localparam int unsigned TIMER_W = $clog2(FWD_TIMEOUT + 1);

  localparam logic [31:0] PARAMS_WORD = {
    3'd0, 5'(ACC_WIDTH), 4'd0, 4'(SAMPLE_WIDTH), 2'd0, 6'(CHANNELS), 3'd0, 5'($clog2(FFT_POINTS))
  };

  localparam logic [15:0] REG_HALF_BIN_WORD = 16'h003C;
  localparam logic [15:0] REG_UPDATE_LATENCY = 16'h0054;
  localparam logic [15:0] REG_HALF_BIN_E1 = 16'h005C;
  localparam logic [31:0] UPDATE_DELAY_INIT = 32'(UPDATE_DELAY_RESET);
  localparam logic [31:0] TMBOC_LO_INIT = 32'h2000_0051;
  localparam logic [31:0] HALF_BIN_INIT = 32'd13120;  // 50 Hz, half a bin of a 10 ms dwell
  localparam logic [31:0] HALF_BIN_E1_INIT = 32'd16400;  // 62.5 Hz, half a bin of an 8 ms dwell

  // LOCAL IRQ AND ERROR BITS
  localparam int unsigned IRQ_FE_FAULT = 8;
  localparam int unsigned IRQ_SNAP_DROP = 9;
  localparam int unsigned IRQ_HIST_READY = 10;  // one per band
  localparam int unsigned IRQ_JOB_DONE = 12;
  localparam int unsigned IRQ_TRACK = 13;
  localparam int unsigned IRQ_LOCK_LOST = 14;
  localparam int unsigned IRQ_TASK_DONE = 15;
  localparam int unsigned ERR_FE_SLIP = 6;
  localparam int unsigned ERR_FE_DOWN = 7;

  // BUS ACCESS
  logic                       acc_valid;
  logic                       acc_write;
  logic     [LITE_ADDR_W-1:0] acc_addr;
  logic     [           31:0] acc_wdata;
  logic     [            3:0] acc_wstrb;
  logic                       acc_done;
  logic                       acc_error;
  logic     [           31:0] acc_rdata;
  logic                       acc_wr;
  logic     [           31:0] wmask;

  // DECODE
  logic                       aligned;
  logic                       in_global;
  logic                       in_fe;
  logic                       in_acq;
  logic                       in_dma;
  logic                       in_loop;
  logic                       in_verify;
  logic                       in_chan;
  target_e                    target_r;

  // LOCAL RESPONSE
  logic                       local_done_r;
  logic                       local_error_r;
  logic                       local_error_nxt;
  logic     [           31:0] local_rdata_r;
  logic     [           31:0] local_rdata_nxt;

  // GLOBAL REGISTERS
  logic     [            3:0] ctrl_r;
  logic     [           31:0] update_delay_r;
  logic     [           32:0] tmboc_r;
  logic     [           31:0] half_bin_r;
  logic     [           31:0] half_bin_e1_r;
  stime_t                     snap_epoch_r;
  logic     [           31:0] snap_period_r;
  logic                       snap_enable_r;
  logic     [           31:0] time_hi_r;
  logic     [   IRQ_BITS-1:0] irq_status_r;
  logic     [   IRQ_BITS-1:0] irq_enable_r;
  logic     [   ERR_BITS-1:0] err_status_r;
  logic                       irq_r;

  // FRONT-END WINDOW AND FAULTS
  logic     [           31:0] fe_rdata;
  logic                       fe_error;
  logic     [           31:0] snap_drops_r;
  logic     [            1:0] slip_seen;
  logic     [            1:0] down_rise;
  logic                       snap_drop_seen;
  logic     [   IRQ_BITS-1:0] irq_set;
  logic     [   ERR_BITS-1:0] err_set;
  logic                       loop_track;
  logic                       loop_lost;
  logic                       task_done;

  // UNIT FORWARDING
  logic                       fwd_busy_r;
  logic     [    TIMER_W-1:0] fwd_timer_r;
  logic     [            1:0] fwd_unit_r;  // 0 DMA, 1 loop, 2 verification
  reg_req_t                   unit_req;
  reg_rsp_t                   unit_rsp;
  logic                       fwd_done;
  logic                       fwd_timeout;

  // SUB-BLOCKS
  logic                       jobq_wr_error;
  logic     [           31:0] jobq_rd_data;
  logic                       jobq_rd_hit;
  logic     [            3:0] jobs_queued;
  logic                       chan_acc_valid;
  logic                       chan_done;
  logic                       chan_error;
  logic     [           31:0] chan_rdata;

  // AXI4-LITE SLAVE
  mls_regs_axil u_axil (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_s_awvalid(i_s_awvalid),
      .o_s_awready(o_s_awready),
      .i_s_awaddr (i_s_awaddr),
      .i_s_wvalid (i_s_wvalid),
      .o_s_wready (o_s_wready),
      .i_s_wdata  (i_s_wdata),
      .i_s_wstrb  (i_s_wstrb),
      .o_s_bvalid (o_s_bvalid),
      .i_s_bready (i_s_bready),
      .o_s_bresp  (o_s_bresp),
      .i_s_arvalid(i_s_arvalid),
      .o_s_arready(o_s_arready),
      .i_s_araddr (i_s_araddr),
      .o_s_rvalid (o_s_rvalid),
      .i_s_rready (i_s_rready),
      .o_s_rdata  (o_s_rdata),
      .o_s_rresp  (o_s_rresp),
      .o_acc_valid(acc_valid),
      .o_acc_write(acc_write),
      .o_acc_addr (acc_addr),
      .o_acc_wdata(acc_wdata),
      .o_acc_wstrb(acc_wstrb),
      .i_acc_done (acc_done),
      .i_acc_error(acc_error),
      .i_acc_rdata(acc_rdata)
  );

  // WINDOW DECODE
  // An address that is not word aligned is unmapped, whatever window it falls in.
  assign aligned   = (acc_addr[1:0] == 2'b00);
  assign in_global = aligned && (acc_addr[15:8] == 8'h00);
  assign in_fe     = aligned && (acc_addr[15:8] == 8'h01);
  assign in_acq    = aligned && (acc_addr[15:8] == 8'h02) && (acc_addr[7:6] == 2'b00);
  assign in_dma    = aligned && (acc_addr[15:8] == 8'h03);
  assign in_loop   = aligned && (acc_addr[15:8] == 8'h04);
  assign in_verify = aligned && (acc_addr[15:8] == 8'h05);
  assign in_chan   = aligned && (acc_addr[15:12] == 4'h1);
  assign acc_wr    = acc_valid && acc_write;
  assign wmask     = {{8{acc_wstrb[3]}}, {8{acc_wstrb[2]}}, {8{acc_wstrb[1]}}, {8{acc_wstrb[0]}}};

  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [3:0] strb);
    logic [31:0] word;
    for (int b = 0; b < 4; b++) begin
      word[8*b+:8] = strb[b] ? data[8*b+:8] : old[8*b+:8];
    end
    return word;
  endfunction

  // ACQUISITION WINDOW
  mls_regs_jobq #(
      .CHANNELS(CHANNELS)
  ) u_jobq (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_wr_valid        (acc_wr && in_acq),
      .i_wr_addr         (acc_addr[5:0]),
      .i_wr_data         (acc_wdata),
      .i_wr_strb         (acc_wstrb),
      .o_wr_error        (jobq_wr_error),
      .i_rd_addr         (acc_addr[5:0]),
      .o_rd_data         (jobq_rd_data),
      .o_rd_hit          (jobq_rd_hit),
      .o_job_valid       (o_job_valid),
      .i_job_ready       (i_job_ready),
      .o_job             (o_job),
      .o_fft_abort       (o_fft_abort),
      .i_fft_busy        (i_fft_busy),
      .i_bin_cycles      (i_bin_cycles),
      .i_search_cycles   (i_search_cycles),
      .o_queued          (jobs_queued),
      .o_code_busy       (o_queue_code_busy),
      .i_half_bin_word   (half_bin_r),
      .i_half_bin_word_e1(half_bin_e1_r)
  );

  // CHANNEL WINDOW
  assign chan_acc_valid = acc_valid && in_chan;

  mls_regs_chan #(
      .CHANNELS(CHANNELS)
  ) u_chan (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_time           (i_time),
      .i_acc_valid      (chan_acc_valid),
      .i_acc_write      (acc_write),
      .i_acc_channel    (acc_addr[11:7]),
      .i_acc_offset     (acc_addr[6:0]),
      .i_acc_wdata      (acc_wdata),
      .i_acc_wstrb      (acc_wstrb),
      .o_acc_done       (chan_done),
      .o_acc_error      (chan_error),
      .o_acc_rdata      (chan_rdata),
      .i_boundary_valid (i_boundary_valid),
      .i_boundary_slot  (i_boundary_slot),
      .i_boundary_sample(i_boundary_sample),
      .i_chan_state     (i_chan_state),
      .i_prior_release  (i_prior_release),
      .i_prior_channel  (i_prior_channel),
      .o_prior_cfg      (o_prior_cfg),
      .o_prior_valid    (o_prior_valid),
      .o_prior_sample   (o_prior_sample),
      .o_chan_cfg       (o_chan_cfg),
      .o_code_change    (o_code_change),
      .o_cmd_valid      (o_cmd_valid),
      .o_cmd            (o_cmd)
  );

  // LOCAL READS AND WRITE ERRORS
  always_comb begin
    local_rdata_nxt = '0;
    local_error_nxt = 1'b0;
    if (in_global) begin
      unique case ({
        8'h00, acc_addr[7:0]
      })
        REG_ID:             local_rdata_nxt = BLOCK_ID;
        REG_PARAMS:         local_rdata_nxt = PARAMS_WORD;
        REG_CODE_CHIPS:     local_rdata_nxt = 32'(CODE_CHIPS);
        REG_CTRL:           local_rdata_nxt = {28'd0, ctrl_r};
        REG_STATUS: begin
          local_rdata_nxt = {
            20'd0, jobs_queued, 3'd0, i_fft_busy, i_fe_down[1], i_fe_down[0], i_primed
          };
        end
        REG_TIME_LO:        local_rdata_nxt = i_time[31:0];
        REG_TIME_HI:        local_rdata_nxt = time_hi_r;
        REG_IRQ_STATUS:     local_rdata_nxt = 32'(irq_status_r);
        REG_IRQ_ENABLE:     local_rdata_nxt = 32'(irq_enable_r);
        REG_ERR_STATUS:     local_rdata_nxt = 32'(err_status_r);
        REG_UPDATE_DELAY:   local_rdata_nxt = update_delay_r;
        REG_TMBOC_LO:       local_rdata_nxt = tmboc_r[31:0];
        REG_TMBOC_HI:       local_rdata_nxt = {31'd0, tmboc_r[32]};
        REG_HALF_BIN_WORD:  local_rdata_nxt = half_bin_r;
        REG_SNAP_EPOCH_LO:  local_rdata_nxt = snap_epoch_r[31:0];
        REG_SNAP_EPOCH_HI:  local_rdata_nxt = snap_epoch_r[63:32];
        REG_SNAP_PERIOD:    local_rdata_nxt = snap_period_r;
        REG_SNAP_CTRL:      local_rdata_nxt = {31'd0, snap_enable_r};
        REG_SNAP_DROPS:     local_rdata_nxt = i_snap_drops;
        REG_UPDATE_LATENCY: local_rdata_nxt = i_update_latency;
        REG_HALF_BIN_E1:    local_rdata_nxt = half_bin_e1_r;
        default:            local_error_nxt = 1'b1;
      endcase
    end else if (in_fe) begin
      local_rdata_nxt = fe_rdata;
      local_error_nxt = fe_error;
    end else if (in_acq) begin
      local_rdata_nxt = acc_write ? '0 : jobq_rd_data;
      local_error_nxt = !jobq_rd_hit || (acc_write && jobq_wr_error);
    end else begin
      local_error_nxt = 1'b1;
    end
  end

  // GLOBAL REGISTER WRITES
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctrl_r         <= '0;
      update_delay_r <= UPDATE_DELAY_INIT;
      tmboc_r        <= {1'b0, TMBOC_LO_INIT};
      half_bin_r     <= HALF_BIN_INIT;
      half_bin_e1_r  <= HALF_BIN_E1_INIT;
      snap_epoch_r   <= '0;
      snap_period_r  <= '0;
      snap_enable_r  <= 1'b0;
      irq_enable_r   <= '0;
      time_hi_r      <= '0;
    end else begin
      if (acc_valid && !acc_write && in_global && (acc_addr[7:0] == REG_TIME_LO[7:0])) begin
        time_hi_r <= i_time[63:32];
      end
      if (acc_wr && in_global) begin
        unique case ({
          8'h00, acc_addr[7:0]
        })
          REG_CTRL:          ctrl_r <= (ctrl_r & ~wmask[3:0]) | (acc_wdata[3:0] & wmask[3:0]);
          REG_IRQ_ENABLE: begin
            irq_enable_r <= (irq_enable_r & ~wmask[IRQ_BITS-1:0]) |
                            (acc_wdata[IRQ_BITS-1:0] & wmask[IRQ_BITS-1:0]);
          end
          REG_UPDATE_DELAY:  update_delay_r <= merge(update_delay_r, acc_wdata, acc_wstrb);
          REG_TMBOC_LO:      tmboc_r[31:0] <= merge(tmboc_r[31:0], acc_wdata, acc_wstrb);
          REG_TMBOC_HI:      tmboc_r[32] <= acc_wstrb[0] ? acc_wdata[0] : tmboc_r[32];
          REG_HALF_BIN_WORD: half_bin_r <= merge(half_bin_r, acc_wdata, acc_wstrb);
          REG_HALF_BIN_E1:   half_bin_e1_r <= merge(half_bin_e1_r, acc_wdata, acc_wstrb);
          REG_SNAP_EPOCH_LO: begin
            snap_epoch_r[31:0] <= merge(snap_epoch_r[31:0], acc_wdata, acc_wstrb);
          end
          REG_SNAP_EPOCH_HI: begin
            snap_epoch_r[63:32] <= merge(snap_epoch_r[63:32], acc_wdata, acc_wstrb);
          end
          REG_SNAP_PERIOD:   snap_period_r <= merge(snap_period_r, acc_wdata, acc_wstrb);
          REG_SNAP_CTRL:     snap_enable_r <= acc_wstrb[0] ? acc_wdata[0] : snap_enable_r;
          default:           ;
        endcase
      end
    end
  end

  always_comb begin
    o_glb_cfg                  = '0;
    o_glb_cfg.tmboc_mask       = tmboc_r;
    o_glb_cfg.update_delay     = update_delay_r;
    o_glb_cfg.band_enable      = ctrl_r[1:0];
    o_glb_cfg.band_format      = ctrl_r[3:2];
    o_glb_cfg.half_bin_word    = half_bin_r;
    o_glb_cfg.half_bin_word_e1 = half_bin_e1_r;
    o_glb_cfg.snap_epoch       = snap_epoch_r;
    o_glb_cfg.snap_period      = snap_period_r;
    o_glb_cfg.snap_enable      = snap_enable_r;
  end

  // FRONT-END WINDOW
  mls_regs_fe u_fe (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_acc_valid      (acc_valid && in_fe),
      .i_acc_write      (acc_write),
      .i_acc_addr       (acc_addr[7:0]),
      .i_acc_wdata      (acc_wdata),
      .i_acc_wstrb      (acc_wstrb),
      .o_acc_rdata      (fe_rdata),
      .o_acc_error      (fe_error),
      .i_fe_sample_count(i_fe_sample_count),
      .i_fe_sat_count   (i_fe_sat_count),
      .i_fe_gap_count   (i_fe_gap_count),
      .i_fe_down        (i_fe_down),
      .i_slip_count     (i_slip_count),
      .i_gap_end        (i_gap_end),
      .o_fe_cfg         (o_fe_cfg),
      .i_hist_data      (i_hist_data),
      .i_hist_ready     (i_hist_ready),
      .i_hist_missed    (i_hist_missed),
      .i_hist_start     (i_hist_start),
      .i_blanked_count  (i_blanked_count),
      .o_slip_seen      (slip_seen),
      .o_down_rise      (down_rise)
  );

  // INTERRUPT SOURCES
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snap_drops_r <= '0;
    end else begin
      snap_drops_r <= i_snap_drops;
    end
  end

  always_comb begin
    snap_drop_seen = (i_snap_drops != snap_drops_r);

    loop_track = i_loop_ev_valid && (i_loop_ev_code == EV_TRACK);
    loop_lost = i_loop_ev_valid && (i_loop_ev_code inside {EV_LOSS_OF_LOCK, EV_LOST});
    task_done  = i_ver_ev_taken &&
                 (i_ver_ev_code inside {EV_CONFIRM, EV_HANDOVER_DONE, EV_HANDOVER_ABORT, EV_REACQ_DONE});

    irq_set = '0;
    irq_set[7:0] = i_dma_irq;
    irq_set[IRQ_FE_FAULT] = |slip_seen || |down_rise;
    irq_set[IRQ_SNAP_DROP] = snap_drop_seen;
    irq_set[IRQ_HIST_READY] = i_hist_loaded[0];
    irq_set[IRQ_HIST_READY+1] = i_hist_loaded[1];
    irq_set[IRQ_JOB_DONE] = i_acq_done;
    irq_set[IRQ_TRACK] = loop_track;
    irq_set[IRQ_LOCK_LOST] = loop_lost;
    irq_set[IRQ_TASK_DONE] = task_done;

    err_set = i_dma_err;
    err_set[ERR_FE_SLIP] = i_dma_err[ERR_FE_SLIP] || |slip_seen;
    err_set[ERR_FE_DOWN] = i_dma_err[ERR_FE_DOWN] || |down_rise;
  end

  // STICKY STATUS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      err_status_r <= '0;
      irq_r        <= 1'b0;
    end else begin
      logic [IRQ_BITS-1:0] irq_clear;
      logic [ERR_BITS-1:0] err_clear;
      irq_clear = '0;
      err_clear = '0;
      if (acc_wr && in_global && (acc_addr[7:0] == REG_IRQ_STATUS[7:0])) begin
        irq_clear = acc_wdata[IRQ_BITS-1:0] & wmask[IRQ_BITS-1:0];
      end
      if (acc_wr && in_global && (acc_addr[7:0] == REG_ERR_STATUS[7:0]) && acc_wstrb[0]) begin
        err_clear = acc_wdata[ERR_BITS-1:0];
      end

      irq_status_r <= (irq_status_r & ~irq_clear) | irq_set;
      err_status_r <= (err_status_r & ~err_clear) | err_set;
      irq_r <= |(irq_status_r & irq_enable_r);
    end
  end

  assign o_irq = irq_r;

  // UNIT FORWARDING
  always_comb begin
    unit_req             = '0;
    unit_req.valid       = acc_valid && (in_dma || in_loop || in_verify);
    unit_req.write       = acc_write;
    unit_req.addr        = {4'd0, acc_addr[7:0]};
    unit_req.wdata       = acc_wdata;
    unit_req.wstrb       = acc_wstrb;

    o_dma_reg_req        = unit_req;
    o_dma_reg_req.valid  = unit_req.valid && in_dma;
    o_loop_reg_req       = unit_req;
    o_loop_reg_req.valid = unit_req.valid && in_loop;
    o_ver_reg_req        = unit_req;
    o_ver_reg_req.valid  = unit_req.valid && in_verify;

    unique case (fwd_unit_r)
      2'd1:    unit_rsp = i_loop_reg_rsp;
      2'd2:    unit_rsp = i_ver_reg_rsp;
      default: unit_rsp = i_dma_reg_rsp;
    endcase
  end

  // A unit that does not answer within FWD_TIMEOUT cycles gets SLVERR so the bus never hangs.
  assign fwd_timeout = (fwd_timer_r == TIMER_W'(FWD_TIMEOUT));
  assign fwd_done    = fwd_busy_r && (unit_rsp.ready || fwd_timeout);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fwd_busy_r  <= 1'b0;
      fwd_timer_r <= '0;
      fwd_unit_r  <= '0;
    end else if (unit_req.valid) begin
      fwd_busy_r  <= 1'b1;
      fwd_timer_r <= '0;
      fwd_unit_r  <= in_loop ? 2'd1 : (in_verify ? 2'd2 : 2'd0);
    end else if (fwd_done) begin
      fwd_busy_r <= 1'b0;
    end else if (fwd_busy_r) begin
      fwd_timer_r <= fwd_timer_r + 1'b1;
    end
  end

  // RESPONSE SELECT
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      target_r      <= TARGET_LOCAL;
      local_done_r  <= 1'b0;
      local_error_r <= 1'b0;
      local_rdata_r <= '0;
    end else begin
      local_done_r <= acc_valid && !in_chan && !unit_req.valid;
      if (acc_valid) begin
        target_r      <= in_chan ? TARGET_CHAN : (unit_req.valid ? TARGET_UNIT : TARGET_LOCAL);
        local_error_r <= local_error_nxt;
        local_rdata_r <= acc_write ? '0 : local_rdata_nxt;
      end
    end
  end

  always_comb begin
    unique case (target_r)
      TARGET_CHAN: begin
        acc_done  = chan_done;
        acc_error = chan_error;
        acc_rdata = chan_rdata;
      end
      TARGET_UNIT: begin
        acc_done  = fwd_done;
        acc_error = fwd_timeout || unit_rsp.error;
        acc_rdata = unit_rsp.rdata;
      end
      default: begin
        acc_done  = local_done_r;
        acc_error = local_error_r;
        acc_rdata = local_rdata_r;
      end
    endcase
  end

  // UNUSED INPUTS
  logic unused;
  assign unused = ^{i_s_awprot, i_s_arprot, wmask[31:IRQ_BITS]};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_unit_req_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_dma_reg_req.valid, o_loop_reg_req.valid, o_ver_reg_req.valid}
  ));
  a_unit_req_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) unit_req.valid |-> !fwd_busy_r);
  a_fwd_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fwd_busy_r |-> fwd_timer_r <= TIMER_W'(FWD_TIMEOUT));
  a_irq_follows_status :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_irq == $past(
      |(irq_status_r & irq_enable_r)
  ));
`endif

endmodule

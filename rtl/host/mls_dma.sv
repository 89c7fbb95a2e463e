// DMA unit with code loads over AXI4 reads and record rings over AXI4 writes.
module mls_dma
  import mls_pkg::*;
  import mls_axi_pkg::*;
#(
    parameter int unsigned CHANNELS   = 32,
    parameter int unsigned CODE_CHIPS = 10230
) (
    input logic   i_clk,
    input logic   i_rst_n,
    input stime_t i_time,

    // REGISTER WINDOW
    input  reg_req_t i_reg_req,
    output reg_rsp_t o_reg_rsp,

    // CHANNELS
    input  chan_cfg_t                  i_chan_cfg  [CHANNELS],
    input  chan_state_e                i_chan_state[CHANNELS],
    input  logic        [CHANNELS-1:0] i_code_busy,
    output logic        [CHANNELS-1:0] o_load_busy,

    // CODE MEMORY WRITES
    output logic       o_cw_valid  [LANES],
    input  logic       i_cw_ready  [LANES],
    output code_addr_t o_cw_addr   [LANES],
    output code_word_t o_cw_data   [LANES],
    output logic       o_cw_corrupt[LANES],

    // RELOADS
    input  logic [ SLOTS-1:0] i_reload_req [LANES],
    output logic              o_reload_done[LANES],
    output logic [SLOT_W-1:0] o_reload_slot[LANES],
    output logic              o_reload_ok  [LANES],

    // RECORD SOURCES
    input  logic        i_meas_valid,
    output logic        o_meas_ready,
    input  meas_rec_t   i_meas,
    input  logic        i_corr_valid,
    output logic        o_corr_ready,
    input  corr_rec_t   i_corr,
    input  logic        i_acq_valid,
    output logic        o_acq_ready,
    input  acq_result_t i_acq,
    input  logic        i_loop_ev_valid,
    output logic        o_loop_ev_ready,
    input  event_t      i_loop_ev,
    input  logic        i_ver_ev_valid,
    output logic        o_ver_ev_ready,
    input  event_t      i_ver_ev,
    input  logic        i_tb_ev_valid,
    output logic        o_tb_ev_ready,
    input  event_t      i_tb_ev,

    // FLAGS
    output logic [7:0] o_irq_flags,
    output logic [7:0] o_err_flags,

    // AXI4 MASTER
    output logic                o_m_awvalid,
    input  logic                i_m_awready,
    output logic [    ID_W-1:0] o_m_awid,
    output logic [  ADDR_W-1:0] o_m_awaddr,
    output logic [         7:0] o_m_awlen,
    output logic [         2:0] o_m_awsize,
    output logic [         1:0] o_m_awburst,
    output logic [         3:0] o_m_awcache,
    output logic [         2:0] o_m_awprot,
    output logic                o_m_wvalid,
    input  logic                i_m_wready,
    output logic [  DATA_W-1:0] o_m_wdata,
    output logic [DATA_W/8-1:0] o_m_wstrb,
    output logic                o_m_wlast,
    input  logic                i_m_bvalid,
    output logic                o_m_bready,
    input  logic [    ID_W-1:0] i_m_bid,
    input  logic [         1:0] i_m_bresp,
    output logic                o_m_arvalid,
    input  logic                i_m_arready,
    output logic [    ID_W-1:0] o_m_arid,
    output logic [  ADDR_W-1:0] o_m_araddr,
    output logic [         7:0] o_m_arlen,
    output logic [         2:0] o_m_arsize,
    output logic [         1:0] o_m_arburst,
    output logic [         3:0] o_m_arcache,
    output logic [         2:0] o_m_arprot,
    input  logic                i_m_rvalid,
    output logic                o_m_rready,
    input  logic [    ID_W-1:0] i_m_rid,
    input  logic [  DATA_W-1:0] i_m_rdata,
    input  logic [         1:0] i_m_rresp,
    input  logic                i_m_rlast
);

  localparam int unsigned RINGS = 3;
  localparam int unsigned STAGE_DEPTH = 8;
  localparam int unsigned REQ_SLOT_W = $clog2(STAGE_DEPTH) + 1;

  // IRQ_STATUS AND ERR_STATUS BITS
  localparam int unsigned IRQ_LOAD_DONE = 5;
  localparam int unsigned IRQ_LOAD_FAILED = 6;
  localparam int unsigned IRQ_RELOAD_FAILED = 7;
  localparam int unsigned ERR_RECORD_WRITE = 0;
  localparam int unsigned ERR_CODE_READ = 1;
  localparam int unsigned ERR_LOAD_REFUSED = 2;
  localparam int unsigned ERR_PARITY = 3;
  localparam int unsigned ERR_RELOAD_FAILED = 4;
  localparam int unsigned ERR_LOAD_LATE = 5;

  // RING SETTINGS AND STATUS
  logic   [    ADDR_W-1:0] ring_base          [RINGS];
  logic   [          31:0] ring_mask          [RINGS];
  logic                    ring_enable        [RINGS];
  logic   [          31:0] ring_rd_index      [RINGS];
  logic                    ring_restart       [RINGS];
  logic   [          31:0] ring_wr_index      [RINGS];
  logic   [          31:0] ring_issue_index   [RINGS];
  logic   [          31:0] ring_drops         [RINGS];
  logic                    ring_stopped       [RINGS];
  logic                    ring_busy          [RINGS];

  // CODE LOAD COMMAND
  logic                    load_start;
  logic   [    ADDR_W-1:0] load_addr;
  logic   [           8:0] load_words;
  chan_t                   load_channel;
  logic                    load_inject;
  logic   [           8:0] load_inject_word;
  logic                    load_pending;
  logic                    load_result_valid;
  logic   [           1:0] load_result;

  // LOAD EVENTS AND FLAGS
  logic                    load_ev_valid;
  logic                    load_ev_ready;
  event_t                  load_ev;
  logic                    flag_load_done;
  logic                    flag_load_failed;
  logic                    flag_reload_failed;
  logic                    err_code_read;
  logic                    err_load_refused;

  // WRITE PATH
  logic                    req_valid;
  logic                    req_ready;
  logic   [           1:0] req_ring;
  logic   [    ADDR_W-1:0] req_addr;
  logic   [REQ_SLOT_W-1:0] req_slot;
  logic   [           3:0] req_len;
  logic   [     RINGS-1:0] rd_en;
  logic   [REQ_SLOT_W-1:0] rd_slot;
  logic   [           1:0] rd_word;
  logic   [         255:0] rd_data            [RINGS];
  logic                    w_done;
  logic   [           1:0] w_ring;
  logic   [REQ_SLOT_W-1:0] w_slot;
  logic                    b_valid;
  logic   [           1:0] b_ring;
  logic                    b_ok;
  logic   [           4:0] ring_irq;
  logic                    err_record;
  logic                    err_parity;
  logic                    err_load_late;

  // REGISTER WINDOW
  mls_dma_regs #(
      .RINGS(RINGS)
  ) u_regs (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_reg_req          (i_reg_req),
      .o_reg_rsp          (o_reg_rsp),
      .o_base             (ring_base),
      .o_mask             (ring_mask),
      .o_enable           (ring_enable),
      .o_rd_index         (ring_rd_index),
      .o_restart          (ring_restart),
      .i_wr_index         (ring_wr_index),
      .i_issue_index      (ring_issue_index),
      .i_drops            (ring_drops),
      .i_stopped          (ring_stopped),
      .i_busy             (ring_busy),
      .o_load_start       (load_start),
      .o_load_addr        (load_addr),
      .o_load_words       (load_words),
      .o_load_channel     (load_channel),
      .o_load_inject      (load_inject),
      .o_load_inject_word (load_inject_word),
      .i_load_pending     (load_pending),
      .i_load_result_valid(load_result_valid),
      .i_load_result      (load_result)
  );

  // RINGS
  mls_dma_rings #(
      .RINGS      (RINGS),
      .STAGE_DEPTH(STAGE_DEPTH)
  ) u_rings (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_base         (ring_base),
      .i_mask         (ring_mask),
      .i_enable       (ring_enable),
      .i_rd_index     (ring_rd_index),
      .i_restart      (ring_restart),
      .o_wr_index     (ring_wr_index),
      .o_issue_index  (ring_issue_index),
      .o_drops        (ring_drops),
      .o_stopped      (ring_stopped),
      .o_busy         (ring_busy),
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
      .i_load_ev_valid(load_ev_valid),
      .o_load_ev_ready(load_ev_ready),
      .i_load_ev      (load_ev),
      .o_req_valid    (req_valid),
      .i_req_ready    (req_ready),
      .o_req_ring     (req_ring),
      .o_req_addr     (req_addr),
      .o_req_slot     (req_slot),
      .o_req_len      (req_len),
      .i_rd_en        (rd_en),
      .i_rd_slot      (rd_slot),
      .i_rd_word      (rd_word),
      .o_rd_data      (rd_data),
      .i_w_done       (w_done),
      .i_w_ring       (w_ring),
      .i_w_slot       (w_slot),
      .i_b_valid      (b_valid),
      .i_b_ring       (b_ring),
      .i_b_ok         (b_ok),
      .o_irq_flags    (ring_irq),
      .o_err_record   (err_record),
      .o_err_parity   (err_parity),
      .o_err_load_late(err_load_late)
  );

  // WRITE ENGINE
  mls_dma_axi_wr #(
      .RINGS (RINGS),
      .SLOT_W(REQ_SLOT_W)
  ) u_axi_wr (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req_valid(req_valid),
      .o_req_ready(req_ready),
      .i_req_ring (req_ring),
      .i_req_addr (req_addr),
      .i_req_slot (req_slot),
      .i_req_len  (req_len),
      .o_rd_en    (rd_en),
      .o_rd_slot  (rd_slot),
      .o_rd_word  (rd_word),
      .i_rd_data  (rd_data),
      .o_w_done   (w_done),
      .o_w_ring   (w_ring),
      .o_w_slot   (w_slot),
      .o_b_valid  (b_valid),
      .o_b_ring   (b_ring),
      .o_b_ok     (b_ok),
      .o_m_awvalid(o_m_awvalid),
      .i_m_awready(i_m_awready),
      .o_m_awid   (o_m_awid),
      .o_m_awaddr (o_m_awaddr),
      .o_m_awlen  (o_m_awlen),
      .o_m_awsize (o_m_awsize),
      .o_m_awburst(o_m_awburst),
      .o_m_awcache(o_m_awcache),
      .o_m_awprot (o_m_awprot),
      .o_m_wvalid (o_m_wvalid),
      .i_m_wready (i_m_wready),
      .o_m_wdata  (o_m_wdata),
      .o_m_wstrb  (o_m_wstrb),
      .o_m_wlast  (o_m_wlast),
      .i_m_bvalid (i_m_bvalid),
      .o_m_bready (o_m_bready),
      .i_m_bid    (i_m_bid),
      .i_m_bresp  (i_m_bresp)
  );

  // READ ENGINE
  mls_dma_axi_rd #(
      .CHANNELS  (CHANNELS),
      .CODE_CHIPS(CODE_CHIPS)
  ) u_axi_rd (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_time              (i_time),
      .i_load_start        (load_start),
      .i_load_addr         (load_addr),
      .i_load_words        (load_words),
      .i_load_channel      (load_channel),
      .i_load_inject       (load_inject),
      .i_load_inject_word  (load_inject_word),
      .o_load_pending      (load_pending),
      .o_load_result_valid (load_result_valid),
      .o_load_result       (load_result),
      .i_chan_state        (i_chan_state),
      .i_code_busy         (i_code_busy),
      .o_load_busy         (o_load_busy),
      .o_cw_valid          (o_cw_valid),
      .i_cw_ready          (i_cw_ready),
      .o_cw_addr           (o_cw_addr),
      .o_cw_data           (o_cw_data),
      .o_cw_corrupt        (o_cw_corrupt),
      .i_reload_req        (i_reload_req),
      .o_reload_done       (o_reload_done),
      .o_reload_slot       (o_reload_slot),
      .o_reload_ok         (o_reload_ok),
      .o_ev_valid          (load_ev_valid),
      .i_ev_ready          (load_ev_ready),
      .o_ev                (load_ev),
      .o_flag_done         (flag_load_done),
      .o_flag_failed       (flag_load_failed),
      .o_flag_reload_failed(flag_reload_failed),
      .o_err_read          (err_code_read),
      .o_err_refused       (err_load_refused),
      .o_m_arvalid         (o_m_arvalid),
      .i_m_arready         (i_m_arready),
      .o_m_arid            (o_m_arid),
      .o_m_araddr          (o_m_araddr),
      .o_m_arlen           (o_m_arlen),
      .o_m_arsize          (o_m_arsize),
      .o_m_arburst         (o_m_arburst),
      .o_m_arcache         (o_m_arcache),
      .o_m_arprot          (o_m_arprot),
      .i_m_rvalid          (i_m_rvalid),
      .o_m_rready          (o_m_rready),
      .i_m_rid             (i_m_rid),
      .i_m_rdata           (i_m_rdata),
      .i_m_rresp           (i_m_rresp),
      .i_m_rlast           (i_m_rlast)
  );

  // FLAGS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_irq_flags <= '0;
      o_err_flags <= '0;
    end else begin
      o_irq_flags                    <= '0;
      o_irq_flags[4:0]               <= ring_irq;
      o_irq_flags[IRQ_LOAD_DONE]     <= flag_load_done;
      o_irq_flags[IRQ_LOAD_FAILED]   <= flag_load_failed;
      o_irq_flags[IRQ_RELOAD_FAILED] <= flag_reload_failed;

      o_err_flags                    <= '0;
      o_err_flags[ERR_RECORD_WRITE]  <= err_record;
      o_err_flags[ERR_CODE_READ]     <= err_code_read;
      o_err_flags[ERR_LOAD_REFUSED]  <= err_load_refused;
      o_err_flags[ERR_PARITY]        <= err_parity;
      o_err_flags[ERR_RELOAD_FAILED] <= flag_reload_failed;
      o_err_flags[ERR_LOAD_LATE]     <= err_load_late;
    end
  end

  // UNUSED INPUTS
  logic unused;
  assign unused = ^{i_chan_cfg[0]};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_flags_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({o_irq_flags, o_err_flags}));
`endif

endmodule

// Top level of the dual-frequency L1C and L2C baseband.
module mls_gnss
  import mls_pkg::*;
  import mls_axi_pkg::*;
#(
  parameter int unsigned FFT_POINTS = 65536,
  parameter int unsigned CHANNELS = 32,
  parameter int unsigned SAMPLE_WIDTH = 4,
  parameter int unsigned CODE_CHIPS = 10230,
  parameter int unsigned ACC_WIDTH = 28
) (
  // CLOCKS AND RESETS
  input  logic                    i_clk,
  input  logic                    i_rst_n,
  input  logic                    i_l1_clk,
  input  logic                    i_l1_rst_n,
  input  logic                    i_l2_clk,
  input  logic                    i_l2_rst_n,

  // FRONT-END SAMPLES
  input  logic                    i_l1_valid,
  input  logic [SAMPLE_WIDTH-1:0] i_l1_i,
  input  logic [SAMPLE_WIDTH-1:0] i_l1_q,
  input  logic                    i_l2_valid,
  input  logic [SAMPLE_WIDTH-1:0] i_l2_i,
  input  logic [SAMPLE_WIDTH-1:0] i_l2_q,

  // AXI4-LITE SLAVE
  input  logic                    i_s_awvalid,
  output logic                    o_s_awready,
  input  logic [LITE_ADDR_W-1:0]  i_s_awaddr,
  input  logic [2:0]              i_s_awprot,
  input  logic                    i_s_wvalid,
  output logic                    o_s_wready,
  input  logic [31:0]             i_s_wdata,
  input  logic [3:0]              i_s_wstrb,
  output logic                    o_s_bvalid,
  input  logic                    i_s_bready,
  output logic [1:0]              o_s_bresp,
  input  logic                    i_s_arvalid,
  output logic                    o_s_arready,
  input  logic [LITE_ADDR_W-1:0]  i_s_araddr,
  input  logic [2:0]              i_s_arprot,
  output logic                    o_s_rvalid,
  input  logic                    i_s_rready,
  output logic [31:0]             o_s_rdata,
  output logic [1:0]              o_s_rresp,

  // AXI4 MASTER
  output logic                    o_m_awvalid,
  input  logic                    i_m_awready,
  output logic [ID_W-1:0]         o_m_awid,
  output logic [ADDR_W-1:0]       o_m_awaddr,
  output logic [7:0]              o_m_awlen,
  output logic [2:0]              o_m_awsize,
  output logic [1:0]              o_m_awburst,
  output logic [3:0]              o_m_awcache,
  output logic [2:0]              o_m_awprot,
  output logic                    o_m_wvalid,
  input  logic                    i_m_wready,
  output logic [DATA_W-1:0]       o_m_wdata,
  output logic [DATA_W/8-1:0]     o_m_wstrb,
  output logic                    o_m_wlast,
  input  logic                    i_m_bvalid,
  output logic                    o_m_bready,
  input  logic [ID_W-1:0]         i_m_bid,
  input  logic [1:0]              i_m_bresp,
  output logic                    o_m_arvalid,
  input  logic                    i_m_arready,
  output logic [ID_W-1:0]         o_m_arid,
  output logic [ADDR_W-1:0]       o_m_araddr,
  output logic [7:0]              o_m_arlen,
  output logic [2:0]              o_m_arsize,
  output logic [1:0]              o_m_arburst,
  output logic [3:0]              o_m_arcache,
  output logic [2:0]              o_m_arprot,
  input  logic                    i_m_rvalid,
  output logic                    o_m_rready,
  input  logic [ID_W-1:0]         i_m_rid,
  input  logic [DATA_W-1:0]       i_m_rdata,
  input  logic [1:0]              i_m_rresp,
  input  logic                    i_m_rlast,

  // INTERRUPT
  output logic                    o_irq
);

  localparam int unsigned LANE_CHANNELS = CHANNELS / LANES;
  localparam int unsigned CODE_READERS = 3;  // replica, verification, loop engine

  // CONFIGURATION
  glb_cfg_t  glb_cfg;
  chan_cfg_t chan_cfg [CHANNELS];
  chan_cfg_t lane_cfg [LANES][SLOTS];
  logic      code_change [CHANNELS];
  logic      lane_code_change [LANES][SLOTS];

  // SETS REPLACED AT A DUMP BOUNDARY
  chan_cfg_t               prior_cfg [CHANNELS];
  logic                    prior_valid [CHANNELS];
  logic [SET_SAMPLE_W-1:0] prior_sample [CHANNELS];
  logic                    prior_release;
  chan_t                   prior_channel;

  // SAMPLE STREAM
  logic                tick;
  logic [FRAME_W-1:0]  frame_cycle;
  logic [FRAME_W-1:0]  frame_next;
  sample_pair_t        sample;
  stime_t              sample_time;
  stime_t              sample_time_next;
  logic                snap;

  // FRONT-END PORTS TO TIME BASE
  logic [4:0]          fe_fill [2];
  band_sample_t        fe_sample [2];
  logic                fe_overflow [2];
  logic                fe_down [2];
  logic                fe_pop [2];
  logic [31:0]         fe_sample_count [2];
  logic [31:0]         fe_sat_count [2];
  logic [31:0]         fe_gap_count [2];
  fe_cfg_t             fe_cfg [2];
  logic [HIST_LEN_W-1:0] fe_hist_data [2];
  logic                fe_hist_ready [2];
  logic [7:0]          fe_hist_missed [2];
  stime_t              fe_hist_start [2];
  logic                fe_hist_loaded [2];
  logic [31:0]         fe_blanked_count [2];
  logic                frame_last;

  // TIME BASE STATUS
  logic [31:0]         tb_slip_count [2];
  logic [1:0]          tb_primed;
  stime_t              tb_gap_end [2];
  logic [31:0]         tb_snap_drops;
  logic                tb_band_slip [2];

  // ACQUISITION
  logic                job_valid;
  logic                job_ready;
  acq_job_t            job;
  logic                cap_start;
  acq_job_t            cap_job;
  logic                cap_busy;
  logic                cap_done;
  logic                cap_bad;
  stime_t              cap_start_time;
  logic                cap_wr_valid;
  logic [POINT_W-1:0]  cap_wr_addr;
  logic [15:0]         cap_wr_data;
  logic                rep_start;
  acq_job_t            rep_job;
  logic                rep_busy;
  logic                rep_done;
  logic                rep_wr_valid;
  logic [POINT_W-1:0]  rep_wr_addr;
  logic [15:0]         rep_wr_data;
  logic                pk_valid;
  logic                pk_job_start;
  logic                pk_bin_start;
  logic                pk_bin_end;
  logic                pk_job_end;
  logic signed [7:0]   pk_bin;
  logic [7:0]          pk_exponent;
  logic [3:0][15:0]    pk_data;
  logic [3:0][POINT_W-1:0] pk_tau;
  acq_job_t            pk_job;
  stime_t              pk_start_time;
  logic                pk_capture_bad;
  logic                pk_aborted;
  logic [        31:0] pk_saturated;
  logic                pk_busy;
  logic [CHANNELS-1:0] peak_code_busy;
  logic                fft_abort;
  logic                fft_busy;
  logic                acq_busy;
  logic [CHANNELS-1:0] fft_code_busy;
  logic [CHANNELS-1:0] queue_code_busy;
  logic [31:0]         fft_bin_cycles;
  logic [31:0]         fft_search_cycles;
  logic [CHANNELS-1:0] job_code_busy;
  logic                acq_res_valid;
  logic                acq_res_ready;
  acq_result_t         acq_res;
  logic                cand_valid;
  logic                cand_ready;
  acq_result_t         cand_res;
  acq_job_t            cand_job;

  // CODE MEMORY
  logic                cw_valid [LANES];
  logic                cw_ready [LANES];
  code_addr_t          cw_addr [LANES];
  code_word_t          cw_data [LANES];
  logic                cw_corrupt [LANES];
  logic                cr_valid [LANES][CODE_READERS];
  logic                cr_ready [LANES][CODE_READERS];
  code_addr_t          cr_addr [LANES][CODE_READERS];
  logic                cr_rvalid [LANES][CODE_READERS];
  code_word_t          cr_rdata [LANES];
  logic                cr_ok [LANES];
  logic [SLOTS-1:0]    ver_reload [LANES];
  logic                rep_cr_valid;
  logic                rep_cr_ready;
  logic                rep_cr_lane;
  code_addr_t          rep_cr_addr;
  logic                rep_cr_rvalid;
  logic                ver_cr_valid [LANES];
  logic                ver_cr_ready [LANES];
  code_addr_t          ver_cr_addr [LANES];
  logic                ver_cr_rvalid [LANES];
  logic                loop_cr_valid [LANES];
  logic                loop_cr_ready [LANES];
  code_addr_t          loop_cr_addr [LANES];
  logic                loop_cr_rvalid [LANES];
  logic [SLOTS-1:0]    reload_req [LANES];
  logic                reload_done [LANES];
  logic [SLOT_W-1:0]   reload_slot [LANES];
  logic                reload_ok [LANES];
  logic [CHANNELS-1:0] load_busy;

  // LANES AND LOOP ENGINE
  logic                upd_valid [LANES];
  logic [SLOT_W-1:0]   upd_slot [LANES];
  pend_update_t        upd [LANES];
  logic                upd_late [LANES];
  logic                load_refused [LANES];
  logic                load_applied [LANES];
  logic [SLOT_W-1:0]   late_slot [LANES];
  logic                dump_valid [LANES];
  logic                dump_pop [LANES];
  dump_t               dump [LANES];
  logic                boundary_valid [LANES];
  logic [SLOT_W-1:0]   boundary_slot [LANES];
  stime_t              boundary_sample [LANES];
  logic                snap_wr_valid [LANES];
  snap_t               snap_wr [LANES];
  chan_state_e         chan_state [CHANNELS];
  logic [31:0]         loop_update_latency;
  logic                cmd_valid;
  chan_cmd_t           cmd;

  // VERIFICATION
  logic                vreq_valid;
  task_e               vreq_kind;
  estimate_t           vreq;
  logic                vabort_valid;
  chan_t               vabort_channel;
  logic                vload_valid;
  state_load_t         vload;
  logic                hend_valid;
  handover_end_t       hend;
  logic                vrerun_valid;
  chan_t               vrerun_channel;

  // RECORDS AND EVENTS
  logic                meas_valid;
  logic                meas_ready;
  meas_rec_t           meas_rec;
  logic                corr_valid;
  logic                corr_ready;
  corr_rec_t           corr_rec;
  logic                loop_ev_valid;
  logic                loop_ev_ready;
  event_t              loop_ev;
  logic [CHANNELS-1:0] ver_code_busy;  // channels read by verification tasks
  logic                ver_ev_valid;
  logic                ver_ev_ready;
  event_t              ver_ev;
  logic                tb_ev_valid;
  logic                tb_ev_ready;
  event_t              tb_ev;
  logic [7:0]          dma_irq;
  logic [7:0]          dma_err;

  // UNIT REGISTER WINDOWS
  reg_req_t            loop_reg_req;
  reg_rsp_t            loop_reg_rsp;
  reg_req_t            ver_reg_req;
  reg_rsp_t            ver_reg_rsp;
  reg_req_t            dma_reg_req;
  reg_rsp_t            dma_reg_rsp;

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
    .i_time         (sample_time),
    .i_cfg          (fe_cfg[0]),
    .o_sample       (fe_sample[0]),
    .o_fill         (fe_fill[0]),
    .o_overflow     (fe_overflow[0]),
    .o_down         (fe_down[0]),
    .o_sample_count (fe_sample_count[0]),
    .o_sat_count    (fe_sat_count[0]),
    .o_gap_count    (fe_gap_count[0]),
    .o_hist_data    (fe_hist_data[0]),
    .o_hist_ready   (fe_hist_ready[0]),
    .o_hist_missed  (fe_hist_missed[0]),
    .o_hist_start   (fe_hist_start[0]),
    .o_hist_loaded  (fe_hist_loaded[0]),
    .o_blanked_count(fe_blanked_count[0])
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
    .i_time         (sample_time),
    .i_cfg          (fe_cfg[1]),
    .o_sample       (fe_sample[1]),
    .o_fill         (fe_fill[1]),
    .o_overflow     (fe_overflow[1]),
    .o_down         (fe_down[1]),
    .o_sample_count (fe_sample_count[1]),
    .o_sat_count    (fe_sat_count[1]),
    .o_gap_count    (fe_gap_count[1]),
    .o_hist_data    (fe_hist_data[1]),
    .o_hist_ready   (fe_hist_ready[1]),
    .o_hist_missed  (fe_hist_missed[1]),
    .o_hist_start   (fe_hist_start[1]),
    .o_hist_loaded  (fe_hist_loaded[1]),
    .o_blanked_count(fe_blanked_count[1])
  );

  assign frame_last = (frame_cycle == FRAME_W'(FRAME_CYCLES - 1));

  // TIME BASE
  mls_timebase #(
    .CHANNELS(CHANNELS)
  ) u_timebase (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_glb_cfg       (glb_cfg),
    .i_fe_fill       (fe_fill),
    .i_fe_sample     (fe_sample),
    .i_fe_overflow   (fe_overflow),
    .i_fe_down       (fe_down),
    .o_fe_pop        (fe_pop),
    .o_tick          (tick),
    .o_frame_cycle   (frame_cycle),
    .o_frame_next    (frame_next),
    .o_sample        (sample),
    .o_time          (sample_time),
    .o_time_next     (sample_time_next),
    .o_snap          (snap),
    .i_snap_wr_valid (snap_wr_valid),
    .i_snap_wr       (snap_wr),
    .o_meas_valid    (meas_valid),
    .i_meas_ready    (meas_ready),
    .o_meas          (meas_rec),
    .o_event_valid   (tb_ev_valid),
    .i_event_ready   (tb_ev_ready),
    .o_event         (tb_ev),
    .o_slip_count    (tb_slip_count),
    .o_primed        (tb_primed),
    .o_gap_end       (tb_gap_end),
    .o_band_slip     (tb_band_slip),
    .o_snap_drops    (tb_snap_drops)
  );

  // ACQUISITION CAPTURE
  mls_acq_capture #(
    .FFT_POINTS(FFT_POINTS)
  ) u_capture (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_tick        (tick),
    .i_time        (sample_time),
    .i_sample      (sample),
    .i_glb_cfg     (glb_cfg),
    .i_start       (cap_start),
    .i_job         (cap_job),
    .i_abort       (fft_abort),
    .o_busy        (cap_busy),
    .o_done        (cap_done),
    .o_bad         (cap_bad),
    .o_start_time  (cap_start_time),
    .o_wr_valid    (cap_wr_valid),
    .o_wr_addr     (cap_wr_addr),
    .o_wr_data     (cap_wr_data)
  );

  // REPLICA BUILDER
  mls_replica #(
    .FFT_POINTS(FFT_POINTS),
    .CHANNELS  (CHANNELS),
    .CODE_CHIPS(CODE_CHIPS)
  ) u_replica (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_glb_cfg    (glb_cfg),
    .i_chan_cfg   (chan_cfg),
    .i_start      (rep_start),
    .i_job        (rep_job),
    .i_abort      (fft_abort),
    .i_load_busy  (load_busy),
    .o_busy       (rep_busy),
    .o_done       (rep_done),
    .o_cr_valid   (rep_cr_valid),
    .i_cr_ready   (rep_cr_ready),
    .o_cr_lane    (rep_cr_lane),
    .o_cr_addr    (rep_cr_addr),
    .i_cr_rvalid  (rep_cr_rvalid),
    .i_cr_rdata   (cr_rdata[rep_cr_lane]),
    .o_wr_valid   (rep_wr_valid),
    .o_wr_addr    (rep_wr_addr),
    .o_wr_data    (rep_wr_data)
  );

  // FFT ENGINE
  mls_fft #(
    .FFT_POINTS(FFT_POINTS),
    .CHANNELS  (CHANNELS)
  ) u_fft (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_job_valid      (job_valid),
    .o_job_ready      (job_ready),
    .i_job            (job),
    .i_abort          (fft_abort),
    .o_cap_start      (cap_start),
    .o_cap_job        (cap_job),
    .i_cap_done       (cap_done),
    .i_cap_bad        (cap_bad),
    .i_cap_start_time (cap_start_time),
    .i_cap_wr_valid   (cap_wr_valid),
    .i_cap_wr_addr    (cap_wr_addr),
    .i_cap_wr_data    (cap_wr_data),
    .o_rep_start      (rep_start),
    .o_rep_job        (rep_job),
    .i_rep_done       (rep_done),
    .i_rep_wr_valid   (rep_wr_valid),
    .i_rep_wr_addr    (rep_wr_addr),
    .i_rep_wr_data    (rep_wr_data),
    .o_pk_valid       (pk_valid),
    .o_pk_job_start   (pk_job_start),
    .o_pk_bin_start   (pk_bin_start),
    .o_pk_bin_end     (pk_bin_end),
    .o_pk_job_end     (pk_job_end),
    .o_pk_bin         (pk_bin),
    .o_pk_exponent    (pk_exponent),
    .o_pk_data        (pk_data),
    .o_pk_tau         (pk_tau),
    .o_pk_job         (pk_job),
    .o_pk_start_time  (pk_start_time),
    .o_pk_capture_bad (pk_capture_bad),
    .o_pk_aborted     (pk_aborted),
    .o_pk_saturated   (pk_saturated),
    .i_pk_busy        (pk_busy),
    .o_busy           (fft_busy),
    .o_code_busy      (fft_code_busy),
    .o_bin_cycles     (fft_bin_cycles),
    .o_search_cycles  (fft_search_cycles)
  );

  assign acq_busy      = fft_busy || cap_busy || rep_busy;
  assign job_code_busy = fft_code_busy | queue_code_busy | peak_code_busy | ver_code_busy;

  // PEAK SEARCH
  mls_peak #(
    .FFT_POINTS(FFT_POINTS),
    .CHANNELS  (CHANNELS)
  ) u_peak (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_valid         (pk_valid),
    .i_job_start     (pk_job_start),
    .i_bin_start     (pk_bin_start),
    .i_bin_end       (pk_bin_end),
    .i_job_end       (pk_job_end),
    .i_bin           (pk_bin),
    .i_exponent      (pk_exponent),
    .i_data          (pk_data),
    .i_tau           (pk_tau),
    .i_job           (pk_job),
    .i_start_time    (pk_start_time),
    .i_capture_bad   (pk_capture_bad),
    .i_aborted       (pk_aborted),
    .i_saturated     (pk_saturated),
    .o_busy          (pk_busy),
    .o_code_busy     (peak_code_busy),
    .o_result_valid  (acq_res_valid),
    .i_result_ready  (acq_res_ready),
    .o_result        (acq_res),
    .o_cand_valid    (cand_valid),
    .i_cand_ready    (cand_ready),
    .o_cand          (cand_res),
    .o_cand_job      (cand_job)
  );

  // CORRELATOR LANES
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    for (genvar slot = 0; slot < SLOTS; slot++) begin : g_cfg
      if (slot < LANE_CHANNELS) begin : g_used
        assign lane_cfg[lane][slot] = chan_cfg[lane * LANE_CHANNELS + slot];
        assign lane_code_change[lane][slot] = code_change[lane * LANE_CHANNELS + slot];
      end else begin : g_unused
        assign lane_cfg[lane][slot] = '0;
        assign lane_code_change[lane][slot] = 1'b0;
      end
    end

    assign cr_valid[lane][0] = rep_cr_valid && (rep_cr_lane == 1'(lane));
    assign cr_addr[lane][0]  = rep_cr_addr;
    assign cr_valid[lane][1] = ver_cr_valid[lane];
    assign cr_addr[lane][1]  = ver_cr_addr[lane];
    assign cr_valid[lane][2] = loop_cr_valid[lane];
    assign cr_addr[lane][2]  = loop_cr_addr[lane];
    assign ver_cr_ready[lane]   = cr_ready[lane][1];
    assign ver_cr_rvalid[lane]  = cr_rvalid[lane][1];
    assign loop_cr_ready[lane]  = cr_ready[lane][2];
    assign loop_cr_rvalid[lane] = cr_rvalid[lane][2];

    mls_lane #(
      .LANE         (lane),
      .SLOTS_USED   (LANE_CHANNELS),
      .CODE_CHIPS   (CODE_CHIPS),
      .ACC_WIDTH    (ACC_WIDTH),
      .CODE_READERS (CODE_READERS)
    ) u_lane (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_tick           (tick),
      .i_frame_next     (frame_next),
      .i_time           (sample_time),
      .i_time_next      (sample_time_next),
      .i_sample         (sample),
      .i_snap           (snap),
      .i_band_slip      (tb_band_slip),
      .i_glb_cfg        (glb_cfg),
      .i_chan_cfg       (lane_cfg[lane]),
      .i_code_change    (lane_code_change[lane]),
      .i_upd_valid      (upd_valid[lane]),
      .i_upd_slot       (upd_slot[lane]),
      .i_upd            (upd[lane]),
      .o_upd_late       (upd_late[lane]),
      .o_load_refused   (load_refused[lane]),
      .o_load_applied   (load_applied[lane]),
      .o_late_slot      (late_slot[lane]),
      .o_dump_valid     (dump_valid[lane]),
      .i_dump_pop       (dump_pop[lane]),
      .o_dump           (dump[lane]),
      .o_boundary_valid (boundary_valid[lane]),
      .o_boundary_slot  (boundary_slot[lane]),
      .o_boundary_sample(boundary_sample[lane]),
      .o_snap_valid     (snap_wr_valid[lane]),
      .o_snap           (snap_wr[lane]),
      .i_cw_valid       (cw_valid[lane]),
      .o_cw_ready       (cw_ready[lane]),
      .i_cw_addr        (cw_addr[lane]),
      .i_cw_data        (cw_data[lane]),
      .i_cw_corrupt     (cw_corrupt[lane]),
      .i_cr_valid       (cr_valid[lane]),
      .o_cr_ready       (cr_ready[lane]),
      .i_cr_addr        (cr_addr[lane]),
      .o_cr_rvalid      (cr_rvalid[lane]),
      .o_cr_rdata       (cr_rdata[lane]),
      .o_cr_ok          (cr_ok[lane]),
      .i_verify_reload  (ver_reload[lane]),
      .o_reload_req     (reload_req[lane]),
      .i_reload_done    (reload_done[lane]),
      .i_reload_slot    (reload_slot[lane]),
      .i_reload_ok      (reload_ok[lane])
    );
  end

  assign rep_cr_ready  = cr_ready[rep_cr_lane][0];
  assign rep_cr_rvalid = cr_rvalid[rep_cr_lane][0];

  // LOOP AND LOCK ENGINE
  mls_loop #(
    .CHANNELS  (CHANNELS),
    .CODE_CHIPS(CODE_CHIPS)
  ) u_loop (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_time            (sample_time),
    .i_frame_cycle     (frame_cycle),
    .i_glb_cfg         (glb_cfg),
    .i_chan_cfg        (chan_cfg),
    .i_prior_cfg       (prior_cfg),
    .i_prior_valid     (prior_valid),
    .i_prior_sample    (prior_sample),
    .o_prior_release   (prior_release),
    .o_prior_channel   (prior_channel),
    .i_reg_req         (loop_reg_req),
    .o_reg_rsp         (loop_reg_rsp),
    .i_dump_valid      (dump_valid),
    .o_dump_pop        (dump_pop),
    .i_dump            (dump),
    .o_upd_valid       (upd_valid),
    .o_upd_slot        (upd_slot),
    .o_upd             (upd),
    .i_upd_late        (upd_late),
    .i_load_refused    (load_refused),
    .i_load_applied    (load_applied),
    .i_late_slot       (late_slot),
    .o_cr_valid        (loop_cr_valid),
    .i_cr_ready        (loop_cr_ready),
    .o_cr_addr         (loop_cr_addr),
    .i_cr_rvalid       (loop_cr_rvalid),
    .i_cr_rdata        (cr_rdata),
    .i_reload_done     (reload_done),
    .i_reload_slot     (reload_slot),
    .i_reload_ok       (reload_ok),
    .i_cmd_valid       (cmd_valid),
    .i_cmd             (cmd),
    .o_vreq_valid      (vreq_valid),
    .o_vreq_kind       (vreq_kind),
    .o_vreq            (vreq),
    .o_vabort_valid    (vabort_valid),
    .o_vabort_channel  (vabort_channel),
    .o_vrerun_valid    (vrerun_valid),
    .o_vrerun_channel  (vrerun_channel),
    .i_vload_valid     (vload_valid),
    .i_vload           (vload),
    .i_hend_valid      (hend_valid),
    .i_hend            (hend),
    .o_corr_valid      (corr_valid),
    .i_corr_ready      (corr_ready),
    .o_corr            (corr_rec),
    .o_event_valid     (loop_ev_valid),
    .i_event_ready     (loop_ev_ready),
    .o_event           (loop_ev),
    .o_chan_state      (chan_state),
    .o_update_latency  (loop_update_latency)
  );

  // VERIFICATION AND AIDED SEARCH
  mls_verify #(
    .CHANNELS  (CHANNELS),
    .CODE_CHIPS(CODE_CHIPS),
    .FFT_POINTS(FFT_POINTS)
  ) u_verify (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_tick          (tick),
    .i_frame_cycle   (frame_cycle),
    .i_time          (sample_time),
    .i_sample        (sample),
    .i_glb_cfg       (glb_cfg),
    .i_chan_cfg      (chan_cfg),
    .i_chan_state    (chan_state),
    .i_load_busy     (load_busy),
    .o_code_busy     (ver_code_busy),
    .i_reg_req       (ver_reg_req),
    .o_reg_rsp       (ver_reg_rsp),
    .i_cand_valid    (cand_valid),
    .o_cand_ready    (cand_ready),
    .i_cand          (cand_res),
    .i_cand_job      (cand_job),
    .i_req_valid     (vreq_valid),
    .i_req_kind      (vreq_kind),
    .i_req           (vreq),
    .i_abort_valid   (vabort_valid),
    .i_abort_channel (vabort_channel),
    .i_rerun_valid   (vrerun_valid),
    .i_rerun_channel (vrerun_channel),
    .o_load_valid    (vload_valid),
    .o_load          (vload),
    .o_hend_valid    (hend_valid),
    .o_hend          (hend),
    .o_cr_valid      (ver_cr_valid),
    .i_cr_ready      (ver_cr_ready),
    .o_cr_addr       (ver_cr_addr),
    .i_cr_rvalid     (ver_cr_rvalid),
    .i_cr_rdata      (cr_rdata),
    .i_cr_ok         (cr_ok),
    .o_reload_raise  (ver_reload),
    .i_reload_done   (reload_done),
    .i_reload_slot   (reload_slot),
    .i_reload_ok     (reload_ok),
    .o_event_valid   (ver_ev_valid),
    .i_event_ready   (ver_ev_ready),
    .o_event         (ver_ev)
  );

  // DMA AND RECORD RINGS
  mls_dma #(
    .CHANNELS  (CHANNELS),
    .CODE_CHIPS(CODE_CHIPS)
  ) u_dma (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_time         (sample_time),
    .i_reg_req      (dma_reg_req),
    .o_reg_rsp      (dma_reg_rsp),
    .i_chan_cfg     (chan_cfg),
    .i_chan_state   (chan_state),
    .i_code_busy    (job_code_busy),
    .o_load_busy    (load_busy),
    .o_cw_valid     (cw_valid),
    .i_cw_ready     (cw_ready),
    .o_cw_addr      (cw_addr),
    .o_cw_data      (cw_data),
    .o_cw_corrupt   (cw_corrupt),
    .i_reload_req   (reload_req),
    .o_reload_done  (reload_done),
    .o_reload_slot  (reload_slot),
    .o_reload_ok    (reload_ok),
    .i_meas_valid   (meas_valid),
    .o_meas_ready   (meas_ready),
    .i_meas         (meas_rec),
    .i_corr_valid   (corr_valid),
    .o_corr_ready   (corr_ready),
    .i_corr         (corr_rec),
    .i_acq_valid    (acq_res_valid),
    .o_acq_ready    (acq_res_ready),
    .i_acq          (acq_res),
    .i_loop_ev_valid(loop_ev_valid),
    .o_loop_ev_ready(loop_ev_ready),
    .i_loop_ev      (loop_ev),
    .i_ver_ev_valid (ver_ev_valid),
    .o_ver_ev_ready (ver_ev_ready),
    .i_ver_ev       (ver_ev),
    .i_tb_ev_valid  (tb_ev_valid),
    .o_tb_ev_ready  (tb_ev_ready),
    .i_tb_ev        (tb_ev),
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

  // REGISTERS AND COMMANDS
  mls_regs #(
    .FFT_POINTS  (FFT_POINTS),
    .CHANNELS    (CHANNELS),
    .SAMPLE_WIDTH(SAMPLE_WIDTH),
    .CODE_CHIPS  (CODE_CHIPS),
    .ACC_WIDTH   (ACC_WIDTH)
  ) u_regs (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_s_awvalid        (i_s_awvalid),
    .o_s_awready        (o_s_awready),
    .i_s_awaddr         (i_s_awaddr),
    .i_s_awprot         (i_s_awprot),
    .i_s_wvalid         (i_s_wvalid),
    .o_s_wready         (o_s_wready),
    .i_s_wdata          (i_s_wdata),
    .i_s_wstrb          (i_s_wstrb),
    .o_s_bvalid         (o_s_bvalid),
    .i_s_bready         (i_s_bready),
    .o_s_bresp          (o_s_bresp),
    .i_s_arvalid        (i_s_arvalid),
    .o_s_arready        (o_s_arready),
    .i_s_araddr         (i_s_araddr),
    .i_s_arprot         (i_s_arprot),
    .o_s_rvalid         (o_s_rvalid),
    .i_s_rready         (i_s_rready),
    .o_s_rdata          (o_s_rdata),
    .o_s_rresp          (o_s_rresp),
    .i_time             (sample_time),
    .o_glb_cfg          (glb_cfg),
    .o_chan_cfg         (chan_cfg),
    .o_code_change      (code_change),
    .i_boundary_valid   (boundary_valid),
    .i_boundary_slot    (boundary_slot),
    .i_boundary_sample  (boundary_sample),
    .i_chan_state       (chan_state),
    .o_cmd_valid        (cmd_valid),
    .o_cmd              (cmd),
    .i_prior_release    (prior_release),
    .i_prior_channel    (prior_channel),
    .o_prior_cfg        (prior_cfg),
    .o_prior_valid      (prior_valid),
    .o_prior_sample     (prior_sample),
    .o_job_valid        (job_valid),
    .i_job_ready        (job_ready),
    .o_job              (job),
    .o_fft_abort        (fft_abort),
    .o_queue_code_busy  (queue_code_busy),
    .i_fft_busy         (acq_busy),
    .i_bin_cycles       (fft_bin_cycles),
    .i_search_cycles    (fft_search_cycles),
    .i_update_latency   (loop_update_latency),
    .i_fe_sample_count  (fe_sample_count),
    .i_fe_sat_count     (fe_sat_count),
    .i_fe_gap_count     (fe_gap_count),
    .i_fe_down          (fe_down),
    .i_slip_count       (tb_slip_count),
    .i_primed           (tb_primed),
    .i_gap_end          (tb_gap_end),
    .i_snap_drops       (tb_snap_drops),
    .o_fe_cfg           (fe_cfg),
    .i_hist_data        (fe_hist_data),
    .i_hist_ready       (fe_hist_ready),
    .i_hist_missed      (fe_hist_missed),
    .i_hist_start       (fe_hist_start),
    .i_hist_loaded      (fe_hist_loaded),
    .i_blanked_count    (fe_blanked_count),
    .i_acq_done         (acq_res_valid && acq_res_ready),
    .i_loop_ev_valid    (loop_ev_valid),
    .i_loop_ev_code     (loop_ev.code),
    .i_ver_ev_taken     (ver_ev_valid && ver_ev_ready),
    .i_ver_ev_code      (ver_ev.code),
    .i_dma_irq          (dma_irq),
    .i_dma_err          (dma_err),
    .o_loop_reg_req     (loop_reg_req),
    .i_loop_reg_rsp     (loop_reg_rsp),
    .o_ver_reg_req      (ver_reg_req),
    .i_ver_reg_rsp      (ver_reg_rsp),
    .o_dma_reg_req      (dma_reg_req),
    .i_dma_reg_rsp      (dma_reg_rsp),
    .o_irq              (o_irq)
  );

endmodule

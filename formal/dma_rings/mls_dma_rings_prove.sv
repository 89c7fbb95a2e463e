// Proof harness of the record ring indices: room, publication order and error roll-back.
module mls_dma_rings_prove
  import mls_pkg::*;
  import mls_axi_pkg::*;
#(
    parameter int unsigned STAGE_DEPTH = 2,
    parameter int unsigned MAX_LOG = 3,  // largest ring is 2^MAX_LOG records
    localparam int unsigned RINGS = 3,
    localparam int unsigned STAGE_SLOT_W = $clog2(STAGE_DEPTH),
    localparam int unsigned OUT_W = $clog2(MAX_WRITES + 1),
    localparam int unsigned ORDER_W = $clog2(MAX_WRITES)
) (
    input logic i_clk,
    input logic i_rst_n,

    // HOST
    input logic [  RINGS-1:0] i_restart,
    input logic [  RINGS-1:0] i_disable,
    input logic [RINGS*2-1:0] i_size_log,
    input logic [RINGS*4-1:0] i_rd_step,

    // RECORD SOURCES
    input logic i_meas_valid,
    input logic i_corr_valid,
    input logic i_acq_valid,
    input logic i_loop_ev_valid,
    input logic i_ver_ev_valid,
    input logic i_tb_ev_valid,
    input logic i_load_ev_valid,

    // WRITE ENGINE
    input logic       i_req_ready,
    input logic       i_w_done,
    input logic [1:0] i_w_ring,
    input logic       i_b_valid,
    input logic [1:0] i_b_ring,
    input logic       i_b_ok
);

  // HOST MODEL
  // A ring is enabled only by a restart, and its size is taken at the restart. The host
  // moves its read index forward, never past the write index.
  logic [    ADDR_W-1:0]       base                                            [RINGS];
  logic [     RINGS-1:0][31:0] mask_r;
  logic [     RINGS-1:0]       enable_r;
  logic [     RINGS-1:0][31:0] rd_index_r;
  logic [          31:0]       mask                                            [RINGS];
  logic                        enable                                          [RINGS];
  logic [          31:0]       rd_index                                        [RINGS];
  logic                        restart                                         [RINGS];

  // UNIT OUTPUTS
  logic [          31:0]       wr_out                                          [RINGS];
  logic [          31:0]       issue_out                                       [RINGS];
  logic [          31:0]       drops                                           [RINGS];
  logic                        stopped_out                                     [RINGS];
  logic                        busy                                            [RINGS];
  logic [         255:0]       rd_data                                         [RINGS];
  logic                        meas_ready;
  logic                        corr_ready;
  logic                        acq_ready;
  logic                        loop_ev_ready;
  logic                        ver_ev_ready;
  logic                        tb_ev_ready;
  logic                        load_ev_ready;
  logic                        req_valid;
  logic [           1:0]       req_ring;
  logic [    ADDR_W-1:0]       req_addr;
  logic [STAGE_SLOT_W:0]       req_slot;  // top bit picks the event wait stage
  logic [STAGE_SLOT_W:0]       w_slot;
  logic [           3:0]       req_len;
  logic [           4:0]       irq_flags;
  logic                        err_record;
  logic                        err_parity;
  logic                        err_load_late;
  logic                        unused_outputs;

  always_comb begin
    for (int r = 0; r < RINGS; r++) begin
      base[r]     = '0;
      restart[r]  = i_restart[r];
      mask[r]     = mask_r[r];
      enable[r]   = enable_r[r];
      rd_index[r] = rd_index_r[r];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int r = 0; r < RINGS; r++) begin
      if (!i_rst_n) begin
        mask_r[r]     <= '0;
        enable_r[r]   <= 1'b0;
        rd_index_r[r] <= '0;
      end else if (i_restart[r]) begin
        mask_r[r]     <= (32'd1 << i_size_log[2*r+:2]) - 32'd1;
        enable_r[r]   <= 1'b1;
        rd_index_r[r] <= '0;
      end else begin
        if (i_disable[r]) begin
          enable_r[r] <= 1'b0;
        end
        rd_index_r[r] <= rd_index_r[r] + 32'(i_rd_step[4*r+:4]);
      end
    end
  end

  mls_dma_rings #(
      .RINGS      (RINGS),
      .STAGE_DEPTH(STAGE_DEPTH)
  ) u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_base         (base),
      .i_mask         (mask),
      .i_enable       (enable),
      .i_rd_index     (rd_index),
      .i_restart      (restart),
      .o_wr_index     (wr_out),
      .o_issue_index  (issue_out),
      .o_drops        (drops),
      .o_stopped      (stopped_out),
      .o_busy         (busy),
      .i_meas_valid   (i_meas_valid),
      .o_meas_ready   (meas_ready),
      .i_meas         ('0),
      .i_corr_valid   (i_corr_valid),
      .o_corr_ready   (corr_ready),
      .i_corr         ('0),
      .i_acq_valid    (i_acq_valid),
      .o_acq_ready    (acq_ready),
      .i_acq          ('0),
      .i_loop_ev_valid(i_loop_ev_valid),
      .o_loop_ev_ready(loop_ev_ready),
      .i_loop_ev      ('0),
      .i_ver_ev_valid (i_ver_ev_valid),
      .o_ver_ev_ready (ver_ev_ready),
      .i_ver_ev       ('0),
      .i_tb_ev_valid  (i_tb_ev_valid),
      .o_tb_ev_ready  (tb_ev_ready),
      .i_tb_ev        ('0),
      .i_load_ev_valid(i_load_ev_valid),
      .o_load_ev_ready(load_ev_ready),
      .i_load_ev      ('0),
      .o_req_valid    (req_valid),
      .i_req_ready    (i_req_ready),
      .o_req_ring     (req_ring),
      .o_req_addr     (req_addr),
      .o_req_slot     (req_slot),
      .o_req_len      (req_len),
      .i_rd_en        ('0),
      .i_rd_slot      ('0),
      .i_rd_word      ('0),
      .o_rd_data      (rd_data),
      .i_w_done       (i_w_done),
      .i_w_ring       (i_w_ring),
      .i_w_slot       (w_slot),
      .i_b_valid      (i_b_valid),
      .i_b_ring       (i_b_ring),
      .i_b_ok         (i_b_ok),
      .o_irq_flags    (irq_flags),
      .o_err_record   (err_record),
      .o_err_parity   (err_parity),
      .o_err_load_late(err_load_late)
  );

  assign unused_outputs = ^{
    drops[0], drops[1], drops[2], busy[0], busy[1], busy[2], rd_data[0], rd_data[1], rd_data[2],
    meas_ready, corr_ready, acq_ready, loop_ev_ready, ver_ev_ready, tb_ev_ready, load_ev_ready,
    req_addr, req_slot, req_len, irq_flags, err_record, err_parity, err_load_late
  };

  // PACKED VIEWS
  logic [RINGS-1:0][     31:0] wr_index;
  logic [RINGS-1:0][     31:0] issue_index;
  logic [RINGS-1:0]            stopped;
  logic [RINGS-1:0][OUT_W-1:0] outstanding;

  for (genvar r = 0; r < RINGS; r++) begin : g_view
    assign wr_index[r]    = wr_out[r];
    assign issue_index[r] = issue_out[r];
    assign stopped[r]     = stopped_out[r];
    assign outstanding[r] = u_dut.outstanding_r[r];
  end

  // WRITE ENGINE MODEL
  // Data bursts complete in issue order across rings, and responses come in issue order
  // within a ring, because the ring number is the burst ID.
  logic [MAX_WRITES-1:0][      1:0] w_order_r;
  logic [MAX_WRITES-1:0]            w_stage_r;
  logic [   ORDER_W-1:0]            w_head_r;
  logic [     ORDER_W:0]            w_count_r;
  logic [     RINGS-1:0][OUT_W-1:0] in_flight_r;
  logic [     RINGS-1:0][OUT_W-1:0] w_done_r;
  logic [     RINGS-1:0][     31:0] oldest_r;  // index of the oldest record in flight
  logic [     OUT_W+1:0]            total_in_flight;
  logic                             accept;

  assign accept = req_valid && i_req_ready;

  always_comb begin
    total_in_flight = '0;
    for (int r = 0; r < RINGS; r++) begin
      total_in_flight = total_in_flight + (OUT_W + 2)'(in_flight_r[r]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_head_r  <= '0;
      w_count_r <= '0;
      for (int r = 0; r < RINGS; r++) begin
        in_flight_r[r] <= '0;
        w_done_r[r]    <= '0;
        oldest_r[r]    <= '0;
      end
    end else begin
      if (accept) begin
        w_order_r[w_head_r+ORDER_W'(w_count_r)] <= req_ring;
        w_stage_r[w_head_r+ORDER_W'(w_count_r)] <= req_slot[STAGE_SLOT_W];
      end
      if (i_w_done) begin
        w_head_r <= w_head_r + 1'b1;
      end
      w_count_r <= w_count_r + (ORDER_W + 1)'(accept) - (ORDER_W + 1)'(i_w_done);
      for (int r = 0; r < RINGS; r++) begin
        logic ring_accept;
        logic ring_w_done;
        logic ring_answer;
        ring_accept = accept && (32'(req_ring) == r);
        ring_w_done = i_w_done && (32'(i_w_ring) == r);
        ring_answer = i_b_valid && (32'(i_b_ring) == r);
        in_flight_r[r] <= in_flight_r[r] + OUT_W'(ring_accept) - OUT_W'(ring_answer);
        w_done_r[r] <= w_done_r[r] + OUT_W'(ring_w_done) - OUT_W'(ring_answer);
        if (ring_answer) begin
          oldest_r[r] <= oldest_r[r] + 1'b1;
        end else if (ring_accept && (in_flight_r[r] == '0)) begin
          oldest_r[r] <= issue_index[r];
        end
      end
    end
  end

  // The slot of a finished burst names its stage, and the rings use only that bit.
  assign w_slot = {w_stage_r[w_head_r], STAGE_SLOT_W'(0)};

  // BURSTS AWAITING DATA
  logic [RINGS-1:0][OUT_W-1:0] w_waiting;
  logic [OUT_W+1:0]            total_waiting;

  always_comb begin
    total_waiting = '0;
    for (int r = 0; r < RINGS; r++) begin
      total_waiting = total_waiting + (OUT_W + 2)'(in_flight_r[r] - w_done_r[r]);
      w_waiting[r]  = '0;
      for (int i = 0; i < MAX_WRITES; i++) begin
        if ((32'(i) < 32'(w_count_r)) && (32'(w_order_r[w_head_r+ORDER_W'(i)]) == r)) begin
          w_waiting[r] = w_waiting[r] + 1'b1;
        end
      end
    end
  end

  // RESPONSE EVENTS
  logic [RINGS-1:0] answer_ok;
  logic [RINGS-1:0] answer_error;

  always_comb begin
    for (int r = 0; r < RINGS; r++) begin
      answer_ok[r]    = i_b_valid && (32'(i_b_ring) == r) && i_b_ok && !stopped[r];
      answer_error[r] = i_b_valid && (32'(i_b_ring) == r) && !i_b_ok && !stopped[r];
    end
  end

  // PROPERTIES
`ifdef FORMAL
  // verilator lint_off PROCASSINIT
  logic started_r = 1'b0;
  // verilator lint_on PROCASSINIT

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  m_reset_first :
  assume property (@(posedge i_clk) started_r || !i_rst_n);
  m_in_flight_limit :
  assume property (@(posedge i_clk) !i_req_ready || total_in_flight < (OUT_W + 2)'(MAX_WRITES));
  m_w_in_order :
  assume property (@(posedge i_clk) !i_w_done || (w_count_r != '0 && i_w_ring == w_order_r[w_head_r]));
  m_b_after_w :
  assume property (@(posedge i_clk) !i_b_valid || (i_b_ring < 2'(RINGS) && w_done_r[i_b_ring] != '0));

  a_w_count_bound :
  assert property (@(posedge i_clk) !started_r || !i_rst_n || 32'(w_count_r) <= MAX_WRITES);
  a_w_count_total :
  assert property (@(posedge i_clk) !started_r || !i_rst_n || (OUT_W + 2)'(w_count_r) == total_waiting);
  a_in_flight_bound :
  assert property (@(posedge i_clk) !started_r || !i_rst_n || 32'(total_in_flight) <= MAX_WRITES);

  for (genvar r = 0; r < RINGS; r++) begin : g_ring
    m_restart_idle :
    assume property (@(posedge i_clk) !i_restart[r] || (!enable_r[r] && in_flight_r[r] == '0));
    m_size :
    assume property (@(posedge i_clk) 32'(i_size_log[2*r+:2]) <= MAX_LOG);
    m_read_behind_write :
    assume property (@(posedge i_clk) 32'(i_rd_step[4*r+:4]) <= wr_index[r] - rd_index_r[r]);

    a_room :
    assert property (@(posedge i_clk) !started_r || !i_rst_n || issue_index[r] - rd_index_r[r] <= mask_r[r] + 32'd1);
    a_write_behind_issue :
    assert property (@(posedge i_clk) !started_r || !i_rst_n || issue_index[r] - wr_index[r] <= 32'(in_flight_r[r]));
    a_write_names_oldest :
    assert property (@(posedge i_clk) !started_r || !i_rst_n || stopped[r] || in_flight_r[r] == '0 || wr_index[r] == oldest_r[r]);
    a_write_after_okay :
    assert property (@(posedge i_clk) !started_r || !i_rst_n || !$past(
        i_rst_n
    ) || $past(
        i_restart[r]
    ) || wr_index[r] == $past(
        wr_index[r]
    ) || ($past(
        answer_ok[r]
    ) && wr_index[r] == $past(
        oldest_r[r]
    ) + 32'd1));
    a_error_rolls_back :
    assert property (@(posedge i_clk) !started_r || !i_rst_n || !$past(
        i_rst_n && answer_error[r] && !i_restart[r]
    ) || (stopped[r] && issue_index[r] == $past(
        wr_index[r]
    ) && issue_index[r] == $past(
        oldest_r[r]
    )));

    // Induction strengthening
    a_busy_counts :
    assert property (@(posedge i_clk) !started_r || !i_rst_n || outstanding[r] == in_flight_r[r]);
    a_stopped_still :
    assert property (@(posedge i_clk) !started_r || !i_rst_n || !stopped[r] || issue_index[r] == wr_index[r]);
    a_running_span :
    assert property (@(posedge i_clk) !started_r || !i_rst_n || stopped[r] || issue_index[r] - wr_index[r] == 32'(in_flight_r[r]));
    a_w_waiting :
    assert property (@(posedge i_clk) !started_r || !i_rst_n || w_waiting[r] == in_flight_r[r] - w_done_r[r]);
    a_ring_in_flight_bound :
    assert property (@(posedge i_clk) !started_r || !i_rst_n || 32'(in_flight_r[r]) <= MAX_WRITES);
    a_w_done_bound :
    assert property (@(posedge i_clk) !started_r || !i_rst_n || w_done_r[r] <= in_flight_r[r]);
    a_read_behind :
    assert property (@(posedge i_clk) !started_r || !i_rst_n || wr_index[r] - rd_index_r[r] <= issue_index[r] - rd_index_r[r]);
    a_mask_shape :
    assert property (@(posedge i_clk) !started_r || !i_rst_n || (mask_r[r] & (mask_r[r] + 32'd1)) == '0);
    a_mask_small :
    assert property (@(posedge i_clk) !started_r || !i_rst_n || mask_r[r] < (32'd1 << MAX_LOG));

    c_ring_full :
    cover property (@(posedge i_clk) started_r && i_rst_n && mask_r[r] == 32'd1 && issue_index[r] - rd_index_r[r] == 32'd2 && wr_index[r] == 32'd2);
    c_rolled_back :
    cover property (@(posedge i_clk) started_r && i_rst_n && $past(
        answer_error[r]
    ) && in_flight_r[r] != '0);
  end
`else
  for (genvar r = 0; r < RINGS; r++) begin : g_ring
    a_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_index[r] - rd_index_r[r] <= mask_r[r] + 32'd1);
    a_write_behind_issue :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_index[r] - wr_index[r] <= 32'(in_flight_r[r]));
    a_write_after_okay :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_restart[r] && !answer_ok[r] |=> $stable(
        wr_index[r]
    ));
    a_write_names_okay :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      answer_ok[r] && !i_restart[r] |=> wr_index[r] == $past(
        oldest_r[r]
    ) + 32'd1);
    a_error_rolls_back :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      answer_error[r] && !i_restart[r] |=> stopped[r] && issue_index[r] == $past(
        wr_index[r]
    ) && issue_index[r] == $past(
        oldest_r[r]
    ));
    a_write_names_oldest :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !stopped[r] && in_flight_r[r] != '0 |-> wr_index[r] == oldest_r[r]);
    a_stopped_still :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stopped[r] |-> issue_index[r] == wr_index[r]);
    a_running_span :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !stopped[r] |-> issue_index[r] - wr_index[r] == 32'(in_flight_r[r]));
    a_w_waiting :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      w_waiting[r] == in_flight_r[r] - w_done_r[r]);
    a_busy_counts :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) outstanding[r] == in_flight_r[r]);
    a_mask_small :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) mask_r[r] < (32'd1 << MAX_LOG));
  end
`endif

endmodule

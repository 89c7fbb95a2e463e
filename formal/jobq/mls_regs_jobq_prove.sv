// Proof harness of the acquisition job queue: bound, refused pushes, order and flush.
module mls_regs_jobq_prove
  import mls_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // FREE INPUTS
    input logic        i_wr_valid,
    input logic [ 5:0] i_wr_addr,
    input logic [31:0] i_wr_data,
    input logic [ 3:0] i_wr_strb,
    input logic [ 5:0] i_rd_addr,
    input logic        i_job_ready,
    input logic        i_fft_busy,
    input logic [31:0] i_half_bin_word,
    input logic [31:0] i_half_bin_word_e1,
    input logic        i_track              // picks the tracked push
);

  localparam logic [5:0] OFS_PUSH = 6'h20;
  localparam logic [5:0] OFS_CTRL = 6'h28;
  localparam int unsigned PTR_W = $clog2(JOB_QUEUE_DEPTH);

  logic            wr_error;
  logic     [31:0] rd_data;
  logic            rd_hit;
  logic            job_valid;
  acq_job_t        job;
  logic            fft_abort;
  logic     [ 3:0] queued;
  logic     [31:0] code_busy;
  logic            unused_outputs;

  mls_regs_jobq u_dut (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_wr_valid        (i_wr_valid),
      .i_wr_addr         (i_wr_addr),
      .i_wr_data         (i_wr_data),
      .i_wr_strb         (i_wr_strb),
      .o_wr_error        (wr_error),
      .i_rd_addr         (i_rd_addr),
      .o_rd_data         (rd_data),
      .o_rd_hit          (rd_hit),
      .o_job_valid       (job_valid),
      .i_job_ready       (i_job_ready),
      .o_job             (job),
      .o_fft_abort       (fft_abort),
      .i_fft_busy        (i_fft_busy),
      .i_bin_cycles      (32'd0),
      .i_search_cycles   (32'd0),
      .o_queued          (queued),
      .o_code_busy       (code_busy),
      .i_half_bin_word   (i_half_bin_word),
      .i_half_bin_word_e1(i_half_bin_word_e1)
  );

  assign unused_outputs = ^{rd_data, rd_hit, fft_abort, code_busy};

  // OBSERVED TRAFFIC
  logic push;
  logic push_ok;
  logic pop;
  logic flush;
  logic full;

  assign push    = i_wr_valid && (i_wr_addr == OFS_PUSH);
  assign push_ok = push && !wr_error;
  assign pop     = job_valid && i_job_ready;
  assign flush   = i_wr_valid && (i_wr_addr == OFS_CTRL) && i_wr_strb[0] && i_wr_data[0];
  assign full    = (queued == 4'(JOB_QUEUE_DEPTH));

  // A push above the rate or step limit, or of an E1C job on L2, is refused as one into a full queue
  logic rate_bad;
  logic band_bad;
  logic step_bad;

  assign rate_bad = u_dut.staged_job.code_rate > 32'hC000_0000;
  assign band_bad = (u_dut.staged_job.signal_type == ACQ_E1C) && (u_dut.staged_job.band == BAND_L2);
  assign step_bad = u_dut.staged_job.step > (40'd21 << 32);

  // The half-bin offset of an accepted push comes from the word of its signal at that cycle
  logic [31:0] push_half_bin;

  assign push_half_bin = !u_dut.staged_job.half_bin ? 32'd0 :
      (u_dut.staged_job.signal_type == ACQ_E1C) ? i_half_bin_word_e1 : i_half_bin_word;

  // TRACKED ENTRY
  // One push is picked at will and followed by the number of jobs ahead of it.
  logic                 tracking_r;
  logic     [PTR_W-1:0] ahead_r;
  acq_job_t             tracked_r;
  logic                 track_start;
  logic                 track_leave;

  assign track_start = push_ok && i_track && !tracking_r;
  assign track_leave = tracking_r && pop && (ahead_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tracking_r <= 1'b0;
      ahead_r    <= '0;
    end else if (flush || track_leave) begin
      tracking_r <= 1'b0;
    end else if (track_start) begin
      tracking_r <= 1'b1;
      ahead_r    <= PTR_W'(queued - 4'(pop));
    end else if (tracking_r && pop) begin
      ahead_r <= ahead_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (track_start) begin
      tracked_r <= u_dut.staged_job;
    end
  end

  // QUEUE CONTENTS
  acq_job_t             stored   [JOB_QUEUE_DEPTH];
  logic     [PTR_W-1:0] occupied;

  assign occupied = u_dut.tail_r - u_dut.head_r;

  for (genvar slot = 0; slot < JOB_QUEUE_DEPTH; slot++) begin : g_stored
    assign stored[slot] = u_dut.queue_r[slot];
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

  a_count_bound :
  assert property (@(posedge i_clk) !started_r || queued <= 4'(JOB_QUEUE_DEPTH));
  a_full_push_refused :
  assert property (@(posedge i_clk) !started_r || !$past(
      i_rst_n && push && full
  ) || !i_rst_n || queued == $past(
      queued - 4'(pop)
  ));
  a_full_push_error :
  assert property (@(posedge i_clk) !started_r || !i_rst_n || (wr_error == (push && (full || rate_bad || band_bad || step_bad))));
  a_half_bin_at_push :
  assert property (@(posedge i_clk) !started_r || !i_rst_n || !push_ok || u_dut.staged_job.half_bin_word == push_half_bin);
  a_tracked_inside :
  assert property (@(posedge i_clk) !started_r || !i_rst_n || !tracking_r || 4'(ahead_r) < queued);
  a_tracked_stored :
  assert property (@(posedge i_clk) !started_r || !i_rst_n || !tracking_r || stored[u_dut.head_r + ahead_r] == tracked_r);
  a_tracked_order :
  assert property (@(posedge i_clk) !started_r || !i_rst_n || !track_leave || job == tracked_r);
  a_flush_empties :
  assert property (@(posedge i_clk) !started_r || !$past(
      i_rst_n && flush
  ) || !i_rst_n || (queued == '0 && !job_valid));
  a_pointers_agree :
  assert property (@(posedge i_clk) !started_r || !i_rst_n || occupied == queued[PTR_W-1:0]);

  c_full :
  cover property (@(posedge i_clk) started_r && i_rst_n && full && push);
  c_tracked_leaves :
  cover property (@(posedge i_clk) started_r && i_rst_n && track_leave && ahead_r == '0 && queued == 4'd8);
  c_e1c_on_l2 :
  cover property (@(posedge i_clk) started_r && i_rst_n && push && band_bad && !full && !rate_bad);
  c_step_refused :
  cover property (@(posedge i_clk) started_r && i_rst_n && push && step_bad && !full && !rate_bad && !band_bad);
  c_e1c_half_bin_tracked :
  cover property (@(posedge i_clk) started_r && i_rst_n && track_leave && tracked_r.signal_type == ACQ_E1C &&
                  tracked_r.half_bin && tracked_r.half_bin_word != i_half_bin_word_e1);
`else
  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queued <= 4'(JOB_QUEUE_DEPTH));
  a_full_push_refused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push && full |=> queued == $past(
      queued
  ) - 4'($past(
      pop
  )));
  a_full_push_error :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_error == (push && (full || rate_bad || band_bad || step_bad)));
  a_half_bin_at_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    push_ok |-> u_dut.staged_job.half_bin_word == push_half_bin);
  a_tracked_inside :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tracking_r |-> 4'(ahead_r) < queued);
  a_tracked_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) track_leave |-> job == tracked_r);
  a_flush_empties :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flush |=> queued == '0 && !job_valid);
  a_tracked_stored :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    tracking_r |-> stored[u_dut.head_r + ahead_r] == tracked_r);
  a_pointers_agree :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) occupied == queued[PTR_W-1:0]);
`endif

endmodule

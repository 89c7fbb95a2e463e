// Acquisition job staging words and the eight-entry job queue.
module mls_regs_jobq
  import mls_pkg::*;
#(
    parameter int unsigned CHANNELS = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    // REGISTER ACCESS
    input  logic        i_wr_valid,
    input  logic [ 5:0] i_wr_addr,   // byte offset inside the window, 0x00 to 0x3C
    input  logic [31:0] i_wr_data,
    input  logic [ 3:0] i_wr_strb,
    output logic        o_wr_error,  // push refused
    input  logic [ 5:0] i_rd_addr,
    output logic [31:0] o_rd_data,
    output logic        o_rd_hit,

    // FFT ENGINE
    output logic            o_job_valid,
    input  logic            i_job_ready,
    output acq_job_t        o_job,
    output logic            o_fft_abort,
    input  logic            i_fft_busy,
    input  logic     [31:0] i_bin_cycles,
    input  logic     [31:0] i_search_cycles,

    // STATUS
    output logic [         3:0] o_queued,
    output logic [CHANNELS-1:0] o_code_busy, // channels named by a queued job

    // HALF-BIN OFFSETS
    input logic [31:0] i_half_bin_word,
    input logic [31:0] i_half_bin_word_e1
);

  localparam int unsigned STAGE_WORDS = 8;
  localparam int unsigned PTR_W = $clog2(JOB_QUEUE_DEPTH);
  localparam int unsigned COUNT_W = PTR_W + 1;
  localparam logic [5:0] OFS_PUSH = 6'h20;
  localparam logic [5:0] OFS_STATUS = 6'h24;
  localparam logic [5:0] OFS_CTRL = 6'h28;
  localparam logic [5:0] OFS_BIN_CYCLES = 6'h2C;
  localparam logic [5:0] OFS_SEARCH_CYCLES = 6'h30;
  localparam logic [5:0] OFS_WORD8 = 6'h34;
  localparam logic [39:0] STEP_MAX = 40'h15_0000_0000;  // 21 points a sample, the fill writes of a frame

  // STAGING WORDS
  logic [STAGE_WORDS-1:0][31:0] stage_r;
  logic [31:0] word8_r;
  acq_job_t staged_job;

  // QUEUE
  acq_job_t queue_r[JOB_QUEUE_DEPTH];
  logic [PTR_W-1:0] head_r;
  logic [PTR_W-1:0] head_nxt;
  logic [PTR_W-1:0] tail_r;
  logic [PTR_W-1:0] tail_nxt;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic abort_r;
  logic [JOB_QUEUE_DEPTH-1:0] held_r;  // entry holds a queued job
  logic [JOB_QUEUE_DEPTH-1:0] held_nxt;
  logic [CHANNELS-1:0] code_busy_r;
  logic [CHANNELS-1:0] code_busy_nxt;

  logic stage_write;
  logic push;
  logic push_ok;
  logic pop;
  logic flush;
  logic full;
  logic channel_bad;  // staged channel past CHANNELS
  logic rate_bad;  // replica code rate above 3/4 chip a sample
  logic band_bad;  // E1C job on the L2 band
  logic step_bad;  // grid step above STEP_MAX

  // DESCRIPTOR DECODE
  always_comb begin
    staged_job = '0;
    staged_job.id = stage_r[0][7:0];
    staged_job.channel = stage_r[0][12:8];
    staged_job.band = band_e'(stage_r[0][13]);
    staged_job.signal_type = acq_signal_e'(stage_r[0][15:14]);
    staged_job.half_bin = stage_r[0][16];
    staged_job.half_bin_word = !stage_r[0][16] ? 32'd0 :
                               (staged_job.signal_type == ACQ_E1C) ? i_half_bin_word_e1 :
                               i_half_bin_word;
    staged_job.reuse_capture = stage_r[0][17];
    staged_job.confirm = stage_r[0][18];
    staged_job.cap_shift = stage_r[0][21:19];
    staged_job.carr_word = stage_r[1];
    staged_job.code_rate = stage_r[2];
    staged_job.dwell = stage_r[3];
    staged_job.step = {stage_r[5][31:24], stage_r[4]};
    staged_job.bin_count = stage_r[5][8:0];
    staged_job.bin_first = stage_r[5][23:16];
    staged_job.thr_floor = stage_r[6][15:0];
    staged_job.thr_second = stage_r[6][31:16];
    staged_job.window = stage_r[7][15:0];
    staged_job.confirm_m = stage_r[7][19:16];
    staged_job.confirm_n = stage_r[7][23:20];
    staged_job.confirm_thr = stage_r[7][31:24];
    staged_job.cl_chip = word8_r[19:0];
  end

  // WRITES
  assign full        = (count_r == COUNT_W'(JOB_QUEUE_DEPTH));
  assign stage_write = i_wr_valid && !i_wr_addr[5];
  assign push        = i_wr_valid && (i_wr_addr == OFS_PUSH);
  assign channel_bad = (32'(staged_job.channel) >= CHANNELS);
  assign rate_bad    = (staged_job.code_rate[31:30] == 2'b11) && (staged_job.code_rate[29:0] != '0);
  assign band_bad    = (staged_job.signal_type == ACQ_E1C) && (staged_job.band == BAND_L2);
  assign step_bad    = (staged_job.step > STEP_MAX);
  assign push_ok     = push && !full && !channel_bad && !rate_bad && !band_bad && !step_bad;
  assign flush       = i_wr_valid && (i_wr_addr == OFS_CTRL) && i_wr_strb[0] && i_wr_data[0];
  assign pop         = o_job_valid && i_job_ready;
  assign o_wr_error  = push && !push_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_r <= '0;
      word8_r <= '0;
    end else if (stage_write) begin
      for (int b = 0; b < 4; b++) begin
        if (i_wr_strb[b]) begin
          stage_r[i_wr_addr[4:2]][8*b+:8] <= i_wr_data[8*b+:8];
        end
      end
    end else if (i_wr_valid && (i_wr_addr == OFS_WORD8)) begin
      for (int b = 0; b < 4; b++) begin
        if (i_wr_strb[b]) begin
          word8_r[8*b+:8] <= i_wr_data[8*b+:8];
        end
      end
    end
  end

  // QUEUE POINTERS
  always_comb begin
    head_nxt  = head_r;
    tail_nxt  = tail_r;
    count_nxt = count_r;
    if (flush) begin
      head_nxt  = '0;
      tail_nxt  = '0;
      count_nxt = '0;
    end else begin
      if (pop) begin
        head_nxt = head_r + 1'b1;
      end
      if (push_ok) begin
        tail_nxt = tail_r + 1'b1;
      end
      count_nxt = count_r + COUNT_W'(push_ok) - COUNT_W'(pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r  <= '0;
      tail_r  <= '0;
      count_r <= '0;
      abort_r <= 1'b0;
    end else begin
      head_r  <= head_nxt;
      tail_r  <= tail_nxt;
      count_r <= count_nxt;
      abort_r <= i_wr_valid && (i_wr_addr == OFS_CTRL) && i_wr_strb[0] && i_wr_data[1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (push_ok) begin
      queue_r[tail_r] <= staged_job;
    end
  end

  // CODE IN USE
  // The busy set is built from the next queue state, so a pushed channel is busy in the cycle
  // after the push and a popped one clears in the cycle in which the FFT engine marks it.
  always_comb begin
    held_nxt = held_r;
    if (flush) begin
      held_nxt = '0;
    end else begin
      if (pop) begin
        held_nxt[head_r] = 1'b0;
      end
      if (push_ok) begin
        held_nxt[tail_r] = 1'b1;
      end
    end
  end

  always_comb begin
    code_busy_nxt = '0;
    for (int e = 0; e < JOB_QUEUE_DEPTH; e++) begin
      chan_t channel;
      channel = (push_ok && (32'(tail_r) == e)) ? staged_job.channel : queue_r[e].channel;
      for (int c = 0; c < CHANNELS; c++) begin
        if (held_nxt[e] && (32'(channel) == c)) begin
          code_busy_nxt[c] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r      <= '0;
      code_busy_r <= '0;
    end else begin
      held_r      <= held_nxt;
      code_busy_r <= code_busy_nxt;
    end
  end

  assign o_job_valid = (count_r != '0);
  assign o_job       = queue_r[head_r];
  assign o_fft_abort = abort_r;
  assign o_queued    = 4'(count_r);
  assign o_code_busy = code_busy_r;

  // READS
  always_comb begin
    o_rd_data = '0;
    o_rd_hit  = 1'b1;
    if (!i_rd_addr[5]) begin
      o_rd_data = stage_r[i_rd_addr[4:2]];
    end else begin
      unique case (i_rd_addr)
        OFS_PUSH, OFS_CTRL: o_rd_data = '0;
        OFS_STATUS:         o_rd_data = {23'd0, i_fft_busy, 4'd0, 4'(count_r)};
        OFS_BIN_CYCLES:     o_rd_data = i_bin_cycles;
        OFS_SEARCH_CYCLES:  o_rd_data = i_search_cycles;
        OFS_WORD8:          o_rd_data = word8_r;
        default:            o_rd_hit = 1'b0;
      endcase
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_W'(JOB_QUEUE_DEPTH));
  a_full_push_refused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push && full |=> count_r == $past(
      count_r
  ) - COUNT_W'($past(
      pop
  )) || $past(
      flush
  ));
  a_bad_channel_refused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push && channel_bad |-> o_wr_error && !push_ok);
  a_bad_rate_refused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push && rate_bad |-> o_wr_error && !push_ok);
  a_bad_band_refused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push && band_bad |-> o_wr_error && !push_ok);
  a_bad_step_refused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push && step_bad |-> o_wr_error && !push_ok);
  a_queued_rate_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_job_valid |-> o_job.code_rate <= 32'hC000_0000);
  a_queued_step_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_job_valid |-> o_job.step <= STEP_MAX);
  a_queued_channel_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_job_valid |-> 32'(o_job.channel) < CHANNELS);
  a_held_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(held_r) == 32'(count_r));
  a_head_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_job_valid && (32'(o_job.channel) < CHANNELS) |->
    |(o_code_busy & (CHANNELS'(1) << o_job.channel)));
  a_busy_needs_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_code_busy != '0) |-> (count_r != '0));
  a_job_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_job_valid && !i_job_ready && !flush |=> o_job_valid && $stable(
      o_job
  ));
`endif

endmodule

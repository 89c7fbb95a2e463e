// Dwell capture with band select, carrier mixing and the point grid of the FFT buffer.
module mls_acq_capture
  import mls_pkg::*;
  import mls_acq_pkg::*;
#(
    parameter int unsigned FFT_POINTS = 65536
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_tick,
    input  stime_t                     i_time,
    input  sample_pair_t               i_sample,
    input  glb_cfg_t                   i_glb_cfg,
    input  logic                       i_start,
    input  acq_job_t                   i_job,
    input  logic                       i_abort,
    output logic                       o_busy,
    output logic                       o_done,
    output logic                       o_bad,
    output stime_t                     o_start_time,
    output logic                       o_wr_valid,
    output logic         [POINT_W-1:0] o_wr_addr,
    output logic         [       15:0] o_wr_data
);

  localparam int unsigned INDEX_W = POINT_W + 1;  // point index up to N
  localparam int unsigned POS_W = INDEX_W + 32;  // grid position, 2^-32 points
  localparam int unsigned MIX_W = 10;
  localparam int unsigned SUM_W = 24;

  function automatic logic [7:0] point_word(input logic signed [SUM_W-1:0] sum,
                                            input logic [2:0] shift);
    logic signed [SUM_W-1:0] rounded;
    rounded = sum;
    if (shift != '0) begin
      rounded = (sum + (SUM_W'(1) <<< (shift - 1'b1))) >>> shift;
    end
    if (rounded > SUM_W'(127)) begin
      return 8'sd127;
    end
    if (rounded < -SUM_W'(128)) begin
      return -8'sd128;
    end
    return rounded[7:0];
  endfunction

  // CONTROL
  cap_state_e               state_r;
  logic                     fill_mode_r;
  logic         [     31:0] taken_r;
  logic         [     31:0] phase_r;
  logic         [POS_W-1:0] pos_r;
  logic                     bad_r;
  stime_t                   start_time_r;
  logic                     take;
  logic                     take_last;
  band_sample_t             band;
  logic         [     31:0] carrier_step;

  assign band         = (i_job.band == BAND_L2) ? i_sample.l2 : i_sample.l1;
  assign carrier_step = i_job.carr_word + i_job.half_bin_word;
  assign take         = i_tick && ((state_r == CAP_ARMED) || (state_r == CAP_RUN));
  assign take_last    = taken_r == (i_job.dwell - 1'b1);

  // Only some of the configuration and job fields are used here.
  logic unused_fields;
  assign unused_fields = ^{i_glb_cfg, i_job};

  // SAMPLE STAGE
  logic                      smp_valid_r;
  logic                      smp_last_r;
  level_t                    smp_i_r;
  level_t                    smp_q_r;
  logic        [        4:0] smp_index_r;
  logic        [INDEX_W-1:0] smp_point_r;
  logic        [  POS_W-1:0] smp_end_r;

  // MIX STAGE
  logic                      mix_valid_r;
  logic                      mix_last_r;
  logic signed [  MIX_W-1:0] mix_i_r;
  logic signed [  MIX_W-1:0] mix_q_r;
  logic        [INDEX_W-1:0] mix_point_r;
  logic        [INDEX_W-1:0] mix_ceil_end_r;

  // ACCUMULATE
  logic        [INDEX_W-1:0] cur_point_r;
  logic                      have_point_r;
  logic signed [  SUM_W-1:0] sum_i_r;
  logic signed [  SUM_W-1:0] sum_q_r;
  logic                      flush_r;

  // FILL
  logic                      filling_r;
  logic                      fill_last_r;
  logic        [INDEX_W-1:0] next_point_r;
  logic        [INDEX_W-1:0] fill_end_r;
  logic        [       15:0] fill_word_r;

  // WRITE PORT
  logic                      wr_valid_r;
  logic        [POINT_W-1:0] wr_addr_r;
  logic        [       15:0] wr_data_r;
  logic                      done_pend_r;
  logic                      done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      state_r     <= CAP_IDLE;
      taken_r     <= '0;
      smp_valid_r <= 1'b0;
      bad_r       <= 1'b0;
    end else begin
      smp_valid_r <= take;
      unique case (state_r)
        CAP_IDLE: begin
          if (i_start) begin
            state_r <= CAP_ARMED;
            taken_r <= '0;
            bad_r   <= 1'b0;
          end
        end
        CAP_ARMED, CAP_RUN: begin
          if (take) begin
            state_r <= take_last ? CAP_DRAIN : CAP_RUN;
            taken_r <= taken_r + 1'b1;
            bad_r   <= bad_r || band.bad;
          end
        end
        CAP_DRAIN: begin
          if (done_r) begin
            state_r <= CAP_IDLE;
          end
        end
        default: state_r <= CAP_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == CAP_IDLE) begin
      fill_mode_r <= i_job.dwell < 32'(FFT_POINTS);
      phase_r     <= '0;
      pos_r       <= '0;
    end else if (take) begin
      phase_r <= phase_r + carrier_step;
      pos_r   <= pos_r + POS_W'(i_job.step);
    end
    if (take && (state_r == CAP_ARMED)) begin
      start_time_r <= i_time;
    end
    if (take) begin
      smp_last_r  <= take_last;
      smp_i_r     <= band.i;
      smp_q_r     <= band.q;
      smp_index_r <= phase_r[31:27];
      smp_point_r <= pos_r[POS_W-1:32];
      smp_end_r   <= pos_r + POS_W'(i_job.step);
    end
  end

  // MIXER
  always_ff @(posedge i_clk) begin
    logic signed [4:0] c;
    logic signed [4:0] s;
    c = carrier_cos(smp_index_r);
    s = carrier_sin(smp_index_r);
    mix_last_r <= smp_last_r;
    mix_point_r <= smp_point_r;
    mix_ceil_end_r <= smp_end_r[POS_W-1:32] + INDEX_W'(smp_end_r[31:0] != '0);
    mix_i_r    <= MIX_W'(smp_i_r * c) + MIX_W'(smp_q_r * s);
    mix_q_r    <= MIX_W'(smp_q_r * c) - MIX_W'(smp_i_r * s);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      mix_valid_r <= 1'b0;
    end else begin
      mix_valid_r <= smp_valid_r;
    end
  end

  // GRID
  logic close_point;

  assign close_point = mix_valid_r && !fill_mode_r && have_point_r && (mix_point_r != cur_point_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      have_point_r <= 1'b0;
      flush_r      <= 1'b0;
      filling_r    <= 1'b0;
      fill_last_r  <= 1'b0;
      next_point_r <= '0;
    end else begin
      flush_r <= mix_valid_r && !fill_mode_r && mix_last_r;
      if (state_r == CAP_IDLE) begin
        have_point_r <= 1'b0;
        next_point_r <= '0;
      end
      if (mix_valid_r && !fill_mode_r) begin
        have_point_r <= 1'b1;
      end
      if (mix_valid_r && fill_mode_r) begin
        filling_r   <= 1'b1;
        fill_last_r <= mix_last_r;
      end else if (filling_r && (next_point_r >= fill_end_r)) begin
        filling_r <= 1'b0;
      end else if (filling_r) begin
        next_point_r <= next_point_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (mix_valid_r && !fill_mode_r) begin
      cur_point_r <= mix_point_r;
      if (have_point_r && (mix_point_r == cur_point_r)) begin
        sum_i_r <= sum_i_r + SUM_W'(mix_i_r);
        sum_q_r <= sum_q_r + SUM_W'(mix_q_r);
      end else begin
        sum_i_r <= SUM_W'(mix_i_r);
        sum_q_r <= SUM_W'(mix_q_r);
      end
    end
    if (mix_valid_r && fill_mode_r) begin
      fill_end_r <= mix_last_r ? INDEX_W'(FFT_POINTS) : mix_ceil_end_r;
      fill_word_r <= {
        point_word(SUM_W'(mix_i_r), i_job.cap_shift), point_word(SUM_W'(mix_q_r), i_job.cap_shift)
      };
    end
  end

  // WRITES
  logic fill_write;

  assign fill_write = filling_r && !mix_valid_r && (next_point_r < fill_end_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      wr_valid_r  <= 1'b0;
      done_pend_r <= 1'b0;
      done_r      <= 1'b0;
    end else begin
      wr_valid_r <= close_point || flush_r || fill_write;
      done_pend_r <= flush_r || (filling_r && fill_last_r && !mix_valid_r &&
                                 (next_point_r >= fill_end_r));
      done_r <= done_pend_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (close_point || flush_r) begin
      wr_addr_r <= cur_point_r[POINT_W-1:0];
      wr_data_r <= {point_word(sum_i_r, i_job.cap_shift), point_word(sum_q_r, i_job.cap_shift)};
    end else begin
      wr_addr_r <= next_point_r[POINT_W-1:0];
      wr_data_r <= fill_word_r;
    end
  end

  assign o_busy       = state_r != CAP_IDLE;
  assign o_done       = done_r;
  assign o_bad        = bad_r;
  assign o_start_time = start_time_r;
  assign o_wr_valid   = wr_valid_r;
  assign o_wr_addr    = wr_addr_r;
  assign o_wr_data    = wr_data_r;

`ifndef SYNTHESIS
  // Every write of a sample must be out before the next sample is mixed.
  a_fill_in_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    mix_valid_r |-> !(filling_r && (next_point_r < fill_end_r)));
  a_close_not_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(close_point && flush_r));
  a_addr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wr_valid |-> (32'(o_wr_addr) < FFT_POINTS));
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !o_busy);
`endif

endmodule

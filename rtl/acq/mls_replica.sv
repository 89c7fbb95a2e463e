// Replica builder for the L1C and E1C pilots and zero-filled CM and CL codes on the capture grid.
module mls_replica
  import mls_pkg::*;
  import mls_acq_pkg::*;
#(
    parameter int unsigned FFT_POINTS = 65536,
    parameter int unsigned CHANNELS   = 32,
    parameter int unsigned CODE_CHIPS = 10230
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  glb_cfg_t                  i_glb_cfg,
    input  chan_cfg_t                 i_chan_cfg [CHANNELS],
    input  logic                      i_start,
    input  acq_job_t                  i_job,
    input  logic                      i_abort,
    input  logic       [CHANNELS-1:0] i_load_busy,
    output logic                      o_busy,
    output logic                      o_done,
    output logic                      o_cr_valid,
    input  logic                      i_cr_ready,
    output logic                      o_cr_lane,
    output code_addr_t                o_cr_addr,
    input  logic                      i_cr_rvalid,
    input  code_word_t                i_cr_rdata,
    output logic                      o_wr_valid,
    output logic       [ POINT_W-1:0] o_wr_addr,
    output logic       [        15:0] o_wr_data
);

  localparam int unsigned GROUP = 4;
  localparam int unsigned INDEX_W = POINT_W + 1;  // point index up to N
  localparam int unsigned POS_W = INDEX_W + 32;  // grid position, 2^-32 points
  localparam int unsigned SUM_W = 24;
  localparam int unsigned PART_W = 4;  // sum of up to four samples
  localparam int unsigned FIFO_DEPTH_GROUPS = 6;  // covers the five-cycle credit loop
  localparam int unsigned FIFO_PTR_W = 3;
  localparam int unsigned LANE_CHANNELS = CHANNELS / 2;
  localparam int unsigned CHAN_INDEX_W = $clog2(CHANNELS);
  localparam logic [INDEX_W-1:0] POINTS = INDEX_W'(FFT_POINTS);

  localparam int unsigned SHIFT_W = 5;  // bit length of ceil(L / N), up to 23
  localparam int unsigned WIDE_W = SUM_W + 7;

  // Point word sum * 2^7 / 2^b(ceil(L / N)), rounded down. A point holds at
  // most ceil(L / N) samples, so the word always fits in 8 bits.
  function automatic logic [7:0] scaled_word(input logic signed [SUM_W-1:0] sum,
                                             input logic [SHIFT_W-1:0] shift);
    logic signed [WIDE_W-1:0] wide;
    wide = WIDE_W'(sum) <<< 7;
    return 8'(wide >>> shift);
  endfunction

  function automatic logic [SHIFT_W-1:0] shift_of(input logic [31:0] dwell);
    logic [       32:0] per_point;
    logic [SHIFT_W-1:0] length;
    per_point = (33'(dwell) + 33'(FFT_POINTS - 1)) >> $clog2(FFT_POINTS);
    length    = '0;
    for (int b = 0; b < 33; b++) begin
      if (per_point[b]) begin
        length = SHIFT_W'(b + 1);
      end
    end
    return length;
  endfunction

  function automatic logic signed [PART_W-1:0] sample_value(input logic nonzero,
                                                            input logic negative);
    return PART_W'(signed'({nonzero && negative, nonzero}));
  endfunction

  // CONTROL
  rep_state_e                    state_r;
  logic       [CHAN_INDEX_W-1:0] chan_index;
  chan_cfg_t                     chan_cfg;
  logic                          code_start;
  logic                          done_r;
  logic                          jump_taken;

  assign chan_index = CHAN_INDEX_W'(i_job.channel);
  assign chan_cfg   = i_chan_cfg[chan_index];
  assign code_start = state_r == REP_SETUP;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      state_r <= REP_IDLE;
    end else begin
      unique case (state_r)
        REP_IDLE: begin
          if (i_start) begin
            state_r <= REP_WAIT;
          end
        end
        REP_WAIT: begin
          if (!i_load_busy[chan_index]) begin
            state_r <= (i_job.signal_type == ACQ_CL) ? REP_JUMP : REP_SETUP;
          end
        end
        REP_JUMP: begin
          if (jump_taken) begin
            state_r <= REP_SETUP;
          end
        end
        REP_SETUP: state_r <= REP_RUN;
        REP_RUN: begin
          if (done_r) begin
            state_r <= REP_IDLE;
          end
        end
        default:   state_r <= REP_IDLE;
      endcase
    end
  end

  // CHANNEL SETTINGS
  // Held from the last waiting cycle, so a settings write during the build
  // cannot change the code half way.
  logic [ CHIP_W-1:0] code_len_r;
  logic [       31:0] lfsr_taps_r;
  logic [       31:0] lfsr_init_r;
  logic [       19:0] lfsr_len_r;
  logic [       32:0] tmboc_mask_r;
  logic               lane_r;
  logic [ SLOT_W-1:0] slot_r;
  logic [  POS_W-1:0] step_r       [1:GROUP];  // k S
  logic [  POS_W-1:0] step_ceil_r  [1:GROUP];  // k S + 2^32 - 1
  logic               fill_r;
  logic [SHIFT_W-1:0] shift_r;

  always_ff @(posedge i_clk) begin
    if (state_r == REP_WAIT) begin
      code_len_r <= chan_cfg.code_len;
      tmboc_mask_r <= (i_job.signal_type == ACQ_E1C) ? '0 : i_glb_cfg.tmboc_mask;
      lane_r <= 32'(i_job.channel) >= LANE_CHANNELS;
      slot_r       <= (32'(i_job.channel) >= LANE_CHANNELS) ?
          SLOT_W'(32'(i_job.channel) - LANE_CHANNELS) : SLOT_W'(i_job.channel);
      for (int k = 1; k <= GROUP; k++) begin
        step_r[k]      <= POS_W'(i_job.step) * POS_W'(k);
        step_ceil_r[k] <= POS_W'(i_job.step) * POS_W'(k) + POS_W'(33'h0_FFFF_FFFF);
      end
      fill_r  <= i_job.dwell < 32'(FFT_POINTS);
      shift_r <= shift_of(i_job.dwell);
      if (i_job.signal_type == ACQ_CM) begin
        lfsr_taps_r <= chan_cfg.cm_taps;
        lfsr_init_r <= chan_cfg.cm_init;
        lfsr_len_r  <= 20'(chan_cfg.code_len);
      end else begin
        lfsr_taps_r <= chan_cfg.cl_taps;
        lfsr_init_r <= chan_cfg.cl_init;
        lfsr_len_r  <= chan_cfg.cl_len;
      end
    end
  end

  // CL PLACEMENT
  // A CL job starts its generator at cl_chip. Only one jump is in flight at a
  // time, so the answer to an aborted job's request is drained before the next
  // request goes out.
  logic        jump_req_valid;
  logic        jump_req_ready;
  logic        jump_rsp_valid;
  logic [31:0] jump_rsp_state;
  logic [19:0] jump_rsp_position;
  logic [ 0:0] jump_rsp_tag;
  logic        jump_asked_r;
  logic        jump_in_flight_r;
  logic [31:0] lfsr_start_r;
  logic [19:0] lfsr_left_r;
  logic        segment_r;

  assign jump_req_valid = (state_r == REP_JUMP) && !jump_asked_r && !jump_in_flight_r;
  assign jump_taken     = (state_r == REP_JUMP) && jump_asked_r && jump_rsp_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      jump_asked_r     <= 1'b0;
      jump_in_flight_r <= 1'b0;
    end else begin
      if (jump_req_valid && jump_req_ready) begin
        jump_in_flight_r <= 1'b1;
      end else if (jump_rsp_valid) begin
        jump_in_flight_r <= 1'b0;
      end
      if (i_abort || (state_r != REP_JUMP)) begin
        jump_asked_r <= 1'b0;
      end else if (jump_req_valid && jump_req_ready) begin
        jump_asked_r <= 1'b1;
      end
    end
  end

  mls_lfsr_jump #(
      .TAG_W(1)
  ) u_jump (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_req_valid   (jump_req_valid),
      .o_req_ready   (jump_req_ready),
      .i_req_taps    (lfsr_taps_r),
      .i_req_init    (lfsr_init_r),
      .i_req_length  (lfsr_len_r),
      .i_req_base    (i_job.cl_chip),
      .i_req_delta   ('0),
      .i_req_tag     ('0),
      .o_rsp_valid   (jump_rsp_valid),
      .o_rsp_state   (jump_rsp_state),
      .o_rsp_position(jump_rsp_position),
      .o_rsp_tag     (jump_rsp_tag)
  );

  // Generator start, from the jump for a CL job and from the initial state otherwise.
  always_ff @(posedge i_clk) begin
    if (state_r == REP_WAIT) begin
      lfsr_start_r <= (i_job.signal_type == ACQ_CM) ? chan_cfg.cm_init : chan_cfg.cl_init;
      lfsr_left_r  <= (i_job.signal_type == ACQ_CM) ? 20'(chan_cfg.code_len) : chan_cfg.cl_len;
      segment_r    <= i_job.signal_type == ACQ_CL;
    end else if (jump_taken) begin
      lfsr_start_r <= jump_rsp_state;
      lfsr_left_r  <= lfsr_len_r - jump_rsp_position;
    end
  end

  // SAMPLE SOURCE
  logic             credit;
  logic             fire;
  logic             src_valid;
  logic [      2:0] src_count;
  logic [GROUP-1:0] src_nonzero;
  logic [GROUP-1:0] src_negative;
  logic             src_last;

  mls_replica_code u_code (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_abort     (i_abort),
      .i_start     (code_start),
      .i_signal    (i_job.signal_type),
      .i_code_rate (i_job.code_rate),
      .i_dwell     (i_job.dwell),
      .i_code_len  (code_len_r),
      .i_lfsr_taps (lfsr_taps_r),
      .i_lfsr_init (lfsr_init_r),
      .i_lfsr_len  (lfsr_len_r),
      .i_lfsr_start(lfsr_start_r),
      .i_lfsr_left (lfsr_left_r),
      .i_segment   (segment_r),
      .i_tmboc_mask(tmboc_mask_r),
      .i_lane      (lane_r),
      .i_slot      (slot_r),
      .i_credit    (credit),
      .o_fire      (fire),
      .o_cr_valid  (o_cr_valid),
      .i_cr_ready  (i_cr_ready),
      .o_cr_lane   (o_cr_lane),
      .o_cr_addr   (o_cr_addr),
      .i_cr_rvalid (i_cr_rvalid),
      .i_cr_rdata  (i_cr_rdata),
      .o_valid     (src_valid),
      .o_count     (src_count),
      .o_nonzero   (src_nonzero),
      .o_negative  (src_negative),
      .o_last      (src_last)
  );

  // GRID POSITIONS
  logic [  POS_W-1:0] pos_r;
  logic [  POS_W-1:0] pos        [2*GROUP];
  logic [INDEX_W-1:0] floor_idx  [2*GROUP];
  logic [INDEX_W-1:0] ceil_idx   [2*GROUP];
  logic [INDEX_W-1:0] prev_idx_r;
  logic               first_r;

  // The ceiling index comes from its own adder, with 2^32 - 1 folded into the
  // step, so no increment sits behind the position sum.
  logic [  POS_W-1:0] pos_ceil   [1:GROUP];

  assign pos[0]       = pos_r;
  assign floor_idx[0] = pos_r[POS_W-1:32];
  assign ceil_idx[0]  = '0;

  for (genvar k = 1; k <= GROUP; k++) begin : g_index
    assign pos[k]       = pos_r + step_r[k];
    assign pos_ceil[k]  = pos_r + step_ceil_r[k];
    assign floor_idx[k] = pos[k][POS_W-1:32];
    assign ceil_idx[k]  = pos_ceil[k][POS_W-1:32];
  end

  // Counts above GROUP never occur. The spare entries keep every index in range.
  for (genvar k = GROUP + 1; k < 2 * GROUP; k++) begin : g_spare
    assign pos[k]       = '0;
    assign floor_idx[k] = '0;
    assign ceil_idx[k]  = '0;
  end

  always_ff @(posedge i_clk) begin
    if (code_start) begin
      pos_r   <= '0;
      first_r <= 1'b1;
    end else if (src_valid) begin
      pos_r      <= pos[src_count];
      first_r    <= 1'b0;
      prev_idx_r <= floor_idx[src_count-1'b1];
    end
  end

  // GROUP STAGE
  logic               grp_valid_r;
  logic [        2:0] grp_count_r;
  logic               grp_last_r;
  logic [  GROUP-1:0] grp_nonzero_r;
  logic [  GROUP-1:0] grp_negative_r;
  logic [  GROUP-1:0] grp_bound_r;
  logic [INDEX_W-1:0] grp_idx_r      [GROUP];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      grp_valid_r <= 1'b0;
    end else begin
      grp_valid_r <= src_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (src_valid) begin
      grp_count_r    <= src_count;
      grp_last_r     <= src_last;
      grp_nonzero_r  <= src_nonzero;
      grp_negative_r <= src_negative;
      grp_bound_r[0] <= first_r || (floor_idx[0] != prev_idx_r);
      for (int k = 0; k < GROUP; k++) begin
        if (k > 0) begin
          grp_bound_r[k] <= floor_idx[k] != floor_idx[k-1];
        end
        if (!fill_r) begin
          grp_idx_r[k] <= floor_idx[k];
        end else if (src_last && (32'(src_count) == 32'(k + 1))) begin
          grp_idx_r[k] <= POINTS;
        end else begin
          grp_idx_r[k] <= ceil_idx[k+1];
        end
      end
    end
  end

  // GROUP FIFO
  logic [           2:0] fifo_count_r   [2**FIFO_PTR_W];
  logic                  fifo_last_r    [2**FIFO_PTR_W];
  logic [     GROUP-1:0] fifo_nonzero_r [2**FIFO_PTR_W];
  logic [     GROUP-1:0] fifo_negative_r[2**FIFO_PTR_W];
  logic [     GROUP-1:0] fifo_bound_r   [2**FIFO_PTR_W];
  logic [   INDEX_W-1:0] fifo_idx_r     [2**FIFO_PTR_W] [GROUP];
  logic [FIFO_PTR_W-1:0] fifo_read_r;
  logic [FIFO_PTR_W-1:0] fifo_write_r;
  logic [FIFO_PTR_W-1:0] fifo_used_r;
  logic [FIFO_PTR_W-1:0] slots_r;
  logic                  pop;

  assign credit = slots_r != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort || code_start) begin
      fifo_read_r  <= '0;
      fifo_write_r <= '0;
      fifo_used_r  <= '0;
      slots_r      <= FIFO_PTR_W'(FIFO_DEPTH_GROUPS);
    end else begin
      fifo_used_r <= fifo_used_r + FIFO_PTR_W'(grp_valid_r) - FIFO_PTR_W'(pop);
      slots_r     <= slots_r - FIFO_PTR_W'(fire) + FIFO_PTR_W'(pop);
      if (grp_valid_r) begin
        fifo_write_r <= (fifo_write_r == FIFO_PTR_W'(FIFO_DEPTH_GROUPS - 1)) ?
            '0 : fifo_write_r + 1'b1;
      end
      if (pop) begin
        fifo_read_r <= (fifo_read_r == FIFO_PTR_W'(FIFO_DEPTH_GROUPS - 1)) ?
            '0 : fifo_read_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (grp_valid_r) begin
      fifo_count_r[fifo_write_r]    <= grp_count_r;
      fifo_last_r[fifo_write_r]     <= grp_last_r;
      fifo_nonzero_r[fifo_write_r]  <= grp_nonzero_r;
      fifo_negative_r[fifo_write_r] <= grp_negative_r;
      fifo_bound_r[fifo_write_r]    <= grp_bound_r;
      fifo_idx_r[fifo_write_r]      <= grp_idx_r;
    end
  end

  // HEAD OF THE FIFO
  logic                      head_valid;
  logic        [        2:0] head_count;
  logic                      head_last;
  logic        [  GROUP-1:0] head_bound;
  logic        [INDEX_W-1:0] head_idx    [GROUP];
  logic signed [ PART_W-1:0] head_value  [GROUP];
  logic        [        1:0] offset_r;
  logic        [  GROUP-1:0] active;
  logic        [  GROUP-1:0] from_offset;

  assign from_offset = {GROUP{1'b1}} << offset_r;

  assign head_valid = fifo_used_r != '0;
  assign head_count = fifo_count_r[fifo_read_r];
  assign head_last = fifo_last_r[fifo_read_r];
  assign head_bound = fifo_bound_r[fifo_read_r];
  assign head_idx = fifo_idx_r[fifo_read_r];

  for (genvar k = 0; k < GROUP; k++) begin : g_head
    assign head_value[k] = sample_value(
        fifo_nonzero_r[fifo_read_r][k], fifo_negative_r[fifo_read_r][k]
    );
    assign active[k] = head_valid && (3'(k) < head_count) && from_offset[k];
  end

  // ACCUMULATE
  // Each cycle takes the samples up to the second point boundary, so it
  // closes at most one point and a group may take several cycles.
  logic        [  GROUP-1:0] bound_active;
  logic                      has_first;
  logic                      has_second;
  logic        [        1:0] first_at;
  logic        [        1:0] second_at;
  logic signed [ PART_W-1:0] part_old;
  logic signed [ PART_W-1:0] part_new;
  logic        [INDEX_W-1:0] cur_point_r;
  logic                      have_point_r;
  logic signed [  SUM_W-1:0] sum_r;
  logic signed [  SUM_W-1:0] sum_closed;
  logic                      close_point;
  logic                      flush_r;
  logic                      acc_pop;

  assign bound_active = active & head_bound;

  always_comb begin
    has_first  = 1'b0;
    has_second = 1'b0;
    first_at   = '0;
    second_at  = '0;
    for (int k = GROUP - 1; k >= 0; k--) begin
      if (bound_active[k]) begin
        has_second = has_first;
        second_at  = first_at;
        has_first  = 1'b1;
        first_at   = 2'(k);
      end
    end
  end

  always_comb begin
    part_old = '0;
    part_new = '0;
    for (int k = 0; k < GROUP; k++) begin
      if (active[k] && (!has_first || (2'(k) < first_at))) begin
        part_old = part_old + head_value[k];
      end
      if (active[k] && has_first && (2'(k) >= first_at) && (!has_second || (2'(k) < second_at))) begin
        part_new = part_new + head_value[k];
      end
    end
  end

  assign sum_closed  = sum_r + SUM_W'(part_old);
  assign close_point = !fill_r && has_first && have_point_r;
  assign acc_pop     = head_valid && !has_second;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort || code_start) begin
      have_point_r <= 1'b0;
      flush_r      <= 1'b0;
    end else begin
      flush_r <= !fill_r && acc_pop && head_last;
      if (!fill_r && has_first) begin
        have_point_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!fill_r && has_first) begin
      cur_point_r <= head_idx[first_at];
      sum_r       <= SUM_W'(part_new);
    end else if (!fill_r && head_valid) begin
      sum_r <= sum_closed;
    end
  end

  // FILL
  // One sample at a time, one point per cycle.
  logic [INDEX_W-1:0] next_point_r;
  logic [INDEX_W-1:0] fill_end;
  logic               fill_write;
  logic               sample_done;
  logic               fill_pop;
  logic               fill_last;

  assign fill_end    = head_idx[offset_r];
  assign fill_write  = fill_r && head_valid && (next_point_r < fill_end);
  assign sample_done = fill_r && head_valid && ((next_point_r + 1'b1) >= fill_end);
  assign fill_pop    = sample_done && (3'(offset_r) + 3'd1 == head_count);
  assign fill_last   = fill_pop && head_last;
  assign pop         = fill_r ? fill_pop : (!fill_r && acc_pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort || code_start) begin
      next_point_r <= '0;
      offset_r     <= '0;
    end else begin
      if (fill_write) begin
        next_point_r <= next_point_r + 1'b1;
      end
      if (fill_r) begin
        if (fill_pop) begin
          offset_r <= '0;
        end else if (sample_done) begin
          offset_r <= offset_r + 1'b1;
        end
      end else if (head_valid) begin
        offset_r <= has_second ? second_at : '0;
      end
    end
  end

  // WRITES
  logic               wr_valid_r;
  logic [POINT_W-1:0] wr_addr_r;
  logic [       15:0] wr_data_r;
  logic               done_pend_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      wr_valid_r  <= 1'b0;
      done_pend_r <= 1'b0;
      done_r      <= 1'b0;
    end else begin
      wr_valid_r  <= close_point || flush_r || fill_write;
      done_pend_r <= flush_r || fill_last;
      done_r      <= done_pend_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fill_r) begin
      wr_addr_r <= next_point_r[POINT_W-1:0];
      wr_data_r <= {scaled_word(SUM_W'(head_value[offset_r]), shift_r), 8'h00};
    end else if (close_point) begin
      wr_addr_r <= cur_point_r[POINT_W-1:0];
      wr_data_r <= {scaled_word(sum_closed, shift_r), 8'h00};
    end else begin
      wr_addr_r <= cur_point_r[POINT_W-1:0];
      wr_data_r <= {scaled_word(sum_r, shift_r), 8'h00};
    end
  end

  assign o_busy     = state_r != REP_IDLE;
  assign o_done     = done_r;
  assign o_wr_valid = wr_valid_r;
  assign o_wr_addr  = wr_addr_r;
  assign o_wr_data  = wr_data_r;

  // Only the code and grid fields of the job and settings are used here.
  logic unused_fields;
  assign unused_fields = ^{i_glb_cfg, i_job, chan_cfg, cur_point_r[POINT_W], jump_rsp_tag};

`ifndef SYNTHESIS
  logic signed [WIDE_W-1:0] closed_wide;
  assign closed_wide = (WIDE_W'(sum_closed) <<< 7) >>> shift_r;

  a_jump_one_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) jump_req_valid |-> !jump_in_flight_r);
  a_jump_answer_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) jump_rsp_valid |-> jump_in_flight_r);
  a_cl_chip_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    jump_req_valid |-> (lfsr_len_r != '0) && (i_job.cl_chip < lfsr_len_r));
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !o_busy);
  a_channel_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == REP_WAIT) |-> (32'(i_job.channel) < CHANNELS));
  a_fifo_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    grp_valid_r |-> (fifo_used_r < FIFO_PTR_W'(FIFO_DEPTH_GROUPS)) || pop);
  a_fifo_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> head_valid);
  a_credit_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(slots_r) + 32'(fifo_used_r) <= FIFO_DEPTH_GROUPS);
  a_no_code_while_loading :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (state_r == REP_WAIT) |-> !o_cr_valid);
  a_code_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    code_start |-> (code_len_r != '0) && (32'(code_len_r) <= CODE_CHIPS));
  a_word_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    close_point |-> (closed_wide <= WIDE_W'(127)) && (closed_wide >= -WIDE_W'(128)));
  a_one_write_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(close_point && flush_r));
  a_addr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wr_valid |-> (32'(o_wr_addr) < FFT_POINTS));
  a_group_nonempty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    head_valid |-> (3'(offset_r) < head_count));
`endif

endmodule

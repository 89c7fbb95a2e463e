// One pipeline of sixteen verification correlators sharing a state RAM.
module mls_verify_pipe
  import mls_pkg::*;
  import mls_verify_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic         [FRAME_W-1:0] i_frame_cycle,
    input  sample_pair_t               i_sample,
    input  logic         [       32:0] i_tmboc_mask,
    input  group_ctl_t                 i_ctl         [2],
    input  group_cache_t               i_cache       [2],
    output logic         [        1:0] o_result_valid,
    output cell_result_t               o_result
);

  localparam int unsigned WIPE_W = 11;
  localparam logic signed [ACC_W:0] ACC_MAX = (ACC_W + 1)'((1 << (ACC_W - 1)) - 1);
  localparam logic signed [ACC_W:0] ACC_MIN = -ACC_MAX;

  // CODE PHASE STEPS
  function automatic code_phase_t chip_forward(input code_phase_t phase,
                                               input logic [CHIP_W-1:0] code_len);
    code_phase_t next;
    next = phase;
    next.chip = (phase.chip == code_len - 1'b1) ? '0 : phase.chip + 1'b1;
    next.chip_mod33 = (phase.chip_mod33 == 6'd32) ? '0 : phase.chip_mod33 + 1'b1;
    return next;
  endfunction

  // ISSUE
  logic              in_window;
  logic [SLOT_W-1:0] issue_slot;
  logic              issue;

  assign in_window  = (i_frame_cycle >= FRAME_W'(1)) && (i_frame_cycle <= FRAME_W'(SLOTS));
  assign issue_slot = SLOT_W'(i_frame_cycle - FRAME_W'(1));
  assign issue      = in_window && i_ctl[issue_slot[SLOT_W-1]].run;

  // STATE RAM
  cell_state_t              ram_rdata;
  logic                     ram_we;
  logic        [SLOT_W-1:0] ram_waddr;
  cell_state_t              ram_wdata;

  mls_ram_1r1w #(
      .WORDS(SLOTS),
      .WIDTH($bits(cell_state_t))
  ) u_state_ram (
      .i_clk  (i_clk),
      .i_we   (ram_we),
      .i_waddr(ram_waddr),
      .i_wdata(ram_wdata),
      .i_re   (issue),
      .i_raddr(issue_slot),
      .o_rdata(ram_rdata)
  );

  // STAGE 1 START PHASE
  logic                       s1_valid_r;
  logic        [  SLOT_W-1:0] s1_slot_r;
  group_ctl_t                 s1_ctl;
  logic signed [         2:0] s1_cell;
  logic signed [OFFSET_W-1:0] s1_spread;
  logic signed [OFFSET_W-1:0] s1_offset;
  logic signed [        35:0] s1_frac_sum;
  logic signed [         3:0] s1_carry;
  logic signed [    CHIP_W:0] s1_chip_sum;
  logic signed [         6:0] s1_mod33_sum;
  logic                       s1_behind;
  code_phase_t                s1_start_code;
  cell_state_t                s1_state;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s1_slot_r  <= '0;
    end else begin
      s1_valid_r <= issue;
      if (issue) begin
        s1_slot_r <= issue_slot;
      end
    end
  end

  // Composite cells sit half a chip apart, so a cell can be up to two chips
  // from the centre and the carry is a signed chip count.
  assign s1_ctl       = i_ctl[s1_slot_r[SLOT_W-1]];
  assign s1_cell      = {~s1_slot_r[2], s1_slot_r[1:0]};
  assign s1_spread    = s1_ctl.common_offset ? '0 : OFFSET_W'(s1_cell) <<< s1_ctl.spacing;
  assign s1_offset    = s1_ctl.centre + s1_spread;
  assign s1_frac_sum  = $signed({4'b0000, s1_ctl.base_code.frac}) + (36'(s1_offset) <<< 28);
  assign s1_carry     = s1_frac_sum[35:32];
  assign s1_chip_sum  = $signed({1'b0, s1_ctl.base_code.chip}) + (CHIP_W + 1)'(s1_carry);
  assign s1_mod33_sum = $signed({1'b0, s1_ctl.base_code.chip_mod33}) + 7'(s1_carry);
  assign s1_behind    = s1_chip_sum < 0;

  always_comb begin
    s1_start_code      = s1_ctl.base_code;
    s1_start_code.frac = s1_frac_sum[31:0];
    if (s1_behind) begin
      s1_start_code.chip = CHIP_W'(s1_chip_sum + $signed({1'b0, s1_ctl.code_len}));
    end else if (s1_chip_sum >= $signed({1'b0, s1_ctl.code_len})) begin
      s1_start_code.chip = CHIP_W'(s1_chip_sum - $signed({1'b0, s1_ctl.code_len}));
    end else begin
      s1_start_code.chip = CHIP_W'(s1_chip_sum);
    end
    if (s1_mod33_sum < 0) begin
      s1_start_code.chip_mod33 = 6'(s1_mod33_sum + 7'sd33);
    end else if (s1_mod33_sum >= 7'sd33) begin
      s1_start_code.chip_mod33 = 6'(s1_mod33_sum - 7'sd33);
    end else begin
      s1_start_code.chip_mod33 = 6'(s1_mod33_sum);
    end
  end

  // A cell that starts behind the centre's period start has no CM state until
  // it reaches chip 0, where every cell takes the initial state.
  always_comb begin
    s1_state = ram_rdata;
    if (s1_ctl.init) begin
      s1_state.carr_frac  = s1_ctl.base_carr_frac;
      s1_state.code       = s1_start_code;
      s1_state.lfsr_valid = !s1_behind;
      s1_state.lfsr       = s1_ctl.lfsr_start;
      s1_state.lfsr_count = s1_ctl.count_start;
    end
    if (s1_ctl.place) begin
      s1_state.lfsr_valid = 1'b1;
      s1_state.lfsr       = s1_ctl.cell_lfsr[s1_slot_r[CELL_W-1:0]];
      s1_state.lfsr_count = s1_ctl.cell_count[s1_slot_r[CELL_W-1:0]];
    end
  end

  // STAGE 2 REPLICA AND NCO ADVANCE
  logic                      s2_valid_r;
  logic         [SLOT_W-1:0] s2_slot_r;
  cell_state_t               s2_state_r;
  group_ctl_t                s2_ctl;
  group_cache_t              s2_cache;
  logic                      s2_hit;
  logic                      s2_pilot_bit;
  logic                      s2_pilot_neg;
  logic                      s2_pilot_double;
  logic                      s2_data_neg;
  logic                      s2_data_double;
  logic         [      31:0] s2_lfsr_next;
  logic                      s2_lfsr_chip;
  logic         [      32:0] s2_code_sum;
  code_phase_t               s2_code_next;
  band_sample_t              s2_sample;
  logic                      s2_zero;
  logic                      s2_neg;
  logic                      s2_lfsr_valid;
  logic         [      31:0] s2_lfsr;
  logic         [      19:0] s2_lfsr_count;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
      s2_slot_r  <= '0;
    end else begin
      s2_valid_r <= s1_valid_r;
      if (s1_valid_r) begin
        s2_slot_r <= s1_slot_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      s2_state_r <= s1_state;
    end
  end

  assign s2_ctl   = i_ctl[s2_slot_r[SLOT_W-1]];
  assign s2_cache = i_cache[s2_slot_r[SLOT_W-1]];

  always_comb begin
    s2_hit       = 1'b0;
    s2_pilot_bit = 1'b0;
    for (int entry = 0; entry < CACHE_WORDS; entry++) begin
      if (s2_cache[entry].valid && (s2_cache[entry].word == WORD_W'(s2_state_r.code.chip >> 5))) begin
        s2_hit       = 1'b1;
        s2_pilot_bit = s2_cache[entry].pilot[s2_state_r.code.chip[4:0]];
      end
    end
  end

  mls_code_gen u_code_gen (
      .i_frac        (s2_state_r.code.frac),
      .i_chip_mod33  (s2_state_r.code.chip_mod33),
      .i_tmboc_mask  (i_tmboc_mask),
      .i_e1          (s2_ctl.e1),
      .i_pilot_bit   (s2_pilot_bit),
      .i_data_bit    (1'b0),
      .o_pilot_neg   (s2_pilot_neg),
      .o_pilot_double(s2_pilot_double),
      .o_data_neg    (s2_data_neg),
      .o_data_double (s2_data_double),
      .i_lfsr_state  (s2_state_r.lfsr),
      .i_lfsr_taps   (s2_ctl.lfsr_taps),
      .o_lfsr_next   (s2_lfsr_next),
      .o_lfsr_chip   (s2_lfsr_chip)
  );

  assign s2_code_sum = {1'b0, s2_state_r.code.frac} + {1'b0, s2_ctl.code_rate};

  always_comb begin
    s2_code_next      = s2_state_r.code;
    s2_code_next.frac = s2_code_sum[31:0];
    if (s2_code_sum[32]) begin
      s2_code_next = chip_forward(s2_code_next, s2_ctl.code_len);
    end
  end

  // CM AND CL REPLICA
  // CM chips sit on even composite chips and CL chips on odd ones. Entering an
  // even chip steps the generator. CM reloads at chip 0, CL after CL_LEN chips.
  always_comb begin
    s2_zero = s2_ctl.composite &&
              (!s2_state_r.lfsr_valid || (s2_state_r.code.chip[0] != s2_ctl.cl));
    s2_neg = s2_ctl.composite ? s2_lfsr_chip : s2_pilot_neg;
    s2_lfsr_valid = s2_state_r.lfsr_valid;
    s2_lfsr = s2_state_r.lfsr;
    s2_lfsr_count = s2_state_r.lfsr_count;
    if (s2_code_sum[32] && !s2_code_next.chip[0]) begin
      if (!s2_state_r.lfsr_valid) begin
        s2_lfsr_valid = (s2_code_next.chip == '0);
      end else if (s2_ctl.cl) begin
        if (s2_state_r.lfsr_count + 20'd1 == s2_ctl.cl_len) begin
          s2_lfsr       = s2_ctl.lfsr_init;
          s2_lfsr_count = '0;
        end else begin
          s2_lfsr       = s2_lfsr_next;
          s2_lfsr_count = s2_state_r.lfsr_count + 20'd1;
        end
      end else if (s2_code_next.chip == '0) begin
        s2_lfsr = s2_ctl.lfsr_init;
      end else begin
        s2_lfsr = s2_lfsr_next;
      end
    end
  end

  assign s2_sample = (s2_ctl.band == BAND_L2) ? i_sample.l2 : i_sample.l1;

  // STAGE 3 CARRIER WIPE
  logic                     s3_valid_r;
  logic        [SLOT_W-1:0] s3_slot_r;
  logic                     s3_neg_r;
  logic                     s3_double_r;
  logic                     s3_bad_r;
  logic                     s3_zero_r;
  level_t                   s3_i_r;
  level_t                   s3_q_r;
  logic signed [       4:0] s3_cos_r;
  logic signed [       4:0] s3_sin_r;
  cell_state_t              s3_state_r;
  logic signed [WIPE_W-1:0] s3_wipe_i;
  logic signed [WIPE_W-1:0] s3_wipe_q;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
      s3_slot_r  <= '0;
    end else begin
      s3_valid_r <= s2_valid_r;
      if (s2_valid_r) begin
        s3_slot_r <= s2_slot_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_valid_r) begin
      s3_neg_r              <= s2_neg;
      s3_double_r           <= s2_pilot_double;
      s3_bad_r              <= s2_sample.bad;
      s3_zero_r             <= s2_zero;
      s3_i_r                <= s2_sample.i;
      s3_q_r                <= s2_sample.q;
      s3_cos_r              <= carrier_cos(s2_state_r.carr_frac[31:27]);
      s3_sin_r              <= carrier_sin(s2_state_r.carr_frac[31:27]);
      s3_state_r.carr_frac  <= s2_state_r.carr_frac + s2_ctl.carr_rate;
      s3_state_r.code       <= s2_code_next;
      s3_state_r.lfsr_valid <= s2_lfsr_valid;
      s3_state_r.lfsr       <= s2_lfsr;
      s3_state_r.lfsr_count <= s2_lfsr_count;
      s3_state_r.acc_i      <= s2_ctl.dwell_first ? '0 : s2_state_r.acc_i;
      s3_state_r.acc_q      <= s2_ctl.dwell_first ? '0 : s2_state_r.acc_q;
    end
  end

  assign s3_wipe_i = WIPE_W'(s3_i_r) * WIPE_W'(s3_cos_r) + WIPE_W'(s3_q_r) * WIPE_W'(s3_sin_r);
  assign s3_wipe_q = WIPE_W'(s3_q_r) * WIPE_W'(s3_cos_r) - WIPE_W'(s3_i_r) * WIPE_W'(s3_sin_r);

  // STAGE 4 ACCUMULATE
  logic                     s4_valid_r;
  logic        [SLOT_W-1:0] s4_slot_r;
  logic signed [  WIPE_W:0] s4_wipe_i_r;
  logic signed [  WIPE_W:0] s4_wipe_q_r;
  cell_state_t              s4_state_r;
  group_ctl_t               s4_ctl;
  logic signed [   ACC_W:0] s4_sum_i;
  logic signed [   ACC_W:0] s4_sum_q;
  logic signed [ ACC_W-1:0] s4_acc_i;
  logic signed [ ACC_W-1:0] s4_acc_q;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s4_valid_r <= 1'b0;
      s4_slot_r  <= '0;
    end else begin
      s4_valid_r <= s3_valid_r;
      if (s3_valid_r) begin
        s4_slot_r <= s3_slot_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (s3_valid_r) begin
      s4_state_r <= s3_state_r;
      if (s3_bad_r || s3_zero_r) begin
        s4_wipe_i_r <= '0;
        s4_wipe_q_r <= '0;
      end else if (s3_neg_r) begin
        s4_wipe_i_r <= -((WIPE_W + 1)'(s3_wipe_i) <<< s3_double_r);
        s4_wipe_q_r <= -((WIPE_W + 1)'(s3_wipe_q) <<< s3_double_r);
      end else begin
        s4_wipe_i_r <= (WIPE_W + 1)'(s3_wipe_i) <<< s3_double_r;
        s4_wipe_q_r <= (WIPE_W + 1)'(s3_wipe_q) <<< s3_double_r;
      end
    end
  end

  assign s4_ctl   = i_ctl[s4_slot_r[SLOT_W-1]];
  assign s4_sum_i = (ACC_W + 1)'(s4_state_r.acc_i) + (ACC_W + 1)'(s4_wipe_i_r);
  assign s4_sum_q = (ACC_W + 1)'(s4_state_r.acc_q) + (ACC_W + 1)'(s4_wipe_q_r);

  always_comb begin
    if (s4_sum_i > ACC_MAX) begin
      s4_acc_i = ACC_W'(ACC_MAX);
    end else if (s4_sum_i < ACC_MIN) begin
      s4_acc_i = ACC_W'(ACC_MIN);
    end else begin
      s4_acc_i = ACC_W'(s4_sum_i);
    end
    if (s4_sum_q > ACC_MAX) begin
      s4_acc_q = ACC_W'(ACC_MAX);
    end else if (s4_sum_q < ACC_MIN) begin
      s4_acc_q = ACC_W'(ACC_MIN);
    end else begin
      s4_acc_q = ACC_W'(s4_sum_q);
    end
  end

  always_comb begin
    ram_we          = s4_valid_r;
    ram_waddr       = s4_slot_r;
    ram_wdata       = s4_state_r;
    ram_wdata.acc_i = s4_acc_i;
    ram_wdata.acc_q = s4_acc_q;
  end

  // RESULTS
  logic [1:0] result_valid_r;
  cell_result_t result_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      result_valid_r <= '0;
    end else begin
      result_valid_r <= '0;
      if (s4_valid_r && s4_ctl.dwell_last) begin
        result_valid_r[s4_slot_r[SLOT_W-1]] <= 1'b1;
      end
    end
  end

  // The result is read only in the cycle its valid bit is set.
  always_ff @(posedge i_clk) begin
    if (s4_valid_r && s4_ctl.dwell_last) begin
      result_r.index <= s4_slot_r[CELL_W-1:0];
      result_r.acc_i <= s4_acc_i;
      result_r.acc_q <= s4_acc_q;
    end
  end

  assign o_result_valid = result_valid_r;
  assign o_result       = result_r;

  logic unused_bits;
  assign unused_bits = ^{s2_data_neg, s2_data_double, s1_ctl, s2_ctl, s4_ctl};

  // SERVICE TRACKING
  logic [SLOTS-1:0] served_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      served_r <= '0;
    end else if (i_frame_cycle == '0) begin
      served_r <= '0;
    end else if (issue) begin
      served_r[issue_slot] <= 1'b1;
    end
  end

`ifndef SYNTHESIS
  // A slot's write-back must land before the same slot is read in the next
  // frame: read, four stages and the RAM write take WRITE_LATENCY cycles.
  localparam int unsigned WRITE_LATENCY = 5;
  localparam int unsigned SLOT_BUDGET = 21;

  logic [WRITE_LATENCY-2:0]             issue_delay_r;
  logic [WRITE_LATENCY-2:0][SLOT_W-1:0] slot_delay_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_delay_r <= '0;
    end else begin
      issue_delay_r <= {issue_delay_r[WRITE_LATENCY-3:0], issue};
    end
    if (issue || (issue_delay_r != '0)) begin
      slot_delay_r <= {slot_delay_r[WRITE_LATENCY-3:0], issue_slot};
    end
  end

  initial begin
    if (WRITE_LATENCY > SLOT_BUDGET) begin
      $error("verification slot exceeds its 21-cycle budget");
    end
  end

  localparam logic signed [OFFSET_W-1:0] OFFSET_MIN = -7'sd40;
  localparam logic signed [OFFSET_W-1:0] OFFSET_MAX = 7'sd30;

  property p_cell_offset_in_range;
    @(posedge i_clk) disable iff (!i_rst_n)
      s1_valid_r && s1_ctl.run |-> (s1_offset >= OFFSET_MIN) && (s1_offset <= OFFSET_MAX);
  endproperty
  a_cell_offset_in_range :
  assert property (p_cell_offset_in_range);

  property p_write_back_in_budget;
    @(posedge i_clk) disable iff (!i_rst_n)
      issue_delay_r[WRITE_LATENCY-2] |-> ram_we && (ram_waddr == slot_delay_r[WRITE_LATENCY-2]);
  endproperty
  a_write_back_in_budget :
  assert property (p_write_back_in_budget);

  logic [SLOTS-1:0] expected_served;
  assign expected_served = {{(SLOTS / 2) {i_ctl[1].run}}, {(SLOTS / 2) {i_ctl[0].run}}};

  property p_served_once;
    @(posedge i_clk) disable iff (!i_rst_n) issue |-> !served_r[issue_slot];
  endproperty
  a_served_once :
  assert property (p_served_once);

  property p_served_every_sample;
    @(posedge i_clk) disable iff (!i_rst_n)
      (i_frame_cycle == FRAME_W'(FRAME_CYCLES - 1)) |-> (served_r == expected_served);
  endproperty
  a_served_every_sample :
  assert property (p_served_every_sample);

  property p_code_word_cached;
    @(posedge i_clk) disable iff (!i_rst_n) s2_valid_r && !s2_ctl.composite |-> s2_hit;
  endproperty
  a_code_word_cached :
  assert property (p_code_word_cached);

  property p_pipeline_drained;
    @(posedge i_clk) disable iff (!i_rst_n)
      (i_frame_cycle == '0) |-> !(s1_valid_r || s2_valid_r || s3_valid_r || s4_valid_r);
  endproperty
  a_pipeline_drained :
  assert property (p_pipeline_drained);

  // IDLE HOLD
  property p_stage1_held;
    @(posedge i_clk) disable iff (!i_rst_n) !issue |=> $stable(
        s1_slot_r
    );
  endproperty
  a_stage1_held :
  assert property (p_stage1_held);

  property p_stage2_held;
    @(posedge i_clk) disable iff (!i_rst_n) !s1_valid_r |=> $stable(
        {s2_slot_r, s2_state_r}
    );
  endproperty
  a_stage2_held :
  assert property (p_stage2_held);

  property p_stage3_held;
    @(posedge i_clk) disable iff (!i_rst_n) !s2_valid_r |=> $stable(
        {
          s3_slot_r,
          s3_state_r,
          s3_i_r,
          s3_q_r,
          s3_cos_r,
          s3_sin_r,
          s3_neg_r,
          s3_double_r,
          s3_bad_r,
          s3_zero_r
        }
    );
  endproperty
  a_stage3_held :
  assert property (p_stage3_held);

  property p_stage4_held;
    @(posedge i_clk) disable iff (!i_rst_n) !s3_valid_r |=> $stable(
        {s4_slot_r, s4_state_r, s4_wipe_i_r, s4_wipe_q_r}
    );
  endproperty
  a_stage4_held :
  assert property (p_stage4_held);

  property p_result_held;
    @(posedge i_clk) disable iff (!i_rst_n) !(s4_valid_r && s4_ctl.dwell_last) |=> $stable(
        result_r
    );
  endproperty
  a_result_held :
  assert property (p_result_held);
`endif

endmodule

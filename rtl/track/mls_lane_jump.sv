// Places the CM and CL generators of a lane's L2C slots for state loads and code steps.
module mls_lane_jump
  import mls_pkg::*;
  import mls_lane_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  chan_cfg_t                 i_chan_cfg       [SLOTS],
    input  logic                      i_code_change    [SLOTS],
    input  logic         [ SLOTS-1:0] i_load_pending,
    input  logic                      i_upd_valid,
    input  logic         [SLOT_W-1:0] i_upd_slot,
    input  pend_update_t              i_upd,
    input  logic                      i_step_valid,
    input  logic         [SLOT_W-1:0] i_step_slot,
    input  chan_phase_t               i_step_phase,
    input  logic signed  [       7:0] i_step_sixteenths,
    input  logic         [SLOT_W-1:0] i_early_slot,
    input  logic         [SLOT_W-1:0] i_read_slot,
    output logic                      o_ready,
    output logic         [      31:0] o_cm_state,
    output logic         [      31:0] o_cl_state,
    output logic         [      19:0] o_cl_count,
    output logic         [      19:0] o_cm_position
);

  localparam int unsigned GEN_W = 3;
  localparam int unsigned TAG_W = GEN_W + 1 + SLOT_W;
  localparam int unsigned DELTA_W = 8;  // -4 .. +68 generator chips
  localparam int unsigned SUM_W = 42;
  localparam int unsigned CM = 0;
  localparam int unsigned CL = 1;

  typedef struct packed {
    logic [31:0] state;
    logic [19:0] position;
  } result_t;

  typedef struct packed {
    logic [CHIP_W-2:0]         cm_base;  // composite chip over two
    logic [19:0]               cl_base;
    logic signed [DELTA_W-1:0] delta;
  } plan_t;

  // PLANS OF NEW LOADS AND DUE STEPS
  // The generators move by floor(c' / 2) - floor(c / 2) chips, c' counted without the wrap.
  localparam int unsigned LOAD = 0;
  localparam int unsigned STEP = 1;

  logic                         upd_load;
  logic                         upd_placed;
  chan_phase_t [1:0]            source;
  logic        [1:0][SUM_W-1:0] advance;
  logic signed [1:0][      7:0] sixteenths;
  logic signed [1:0][SUM_W-1:0] sum;
  plan_t       [1:0]            plan;

  assign upd_load   = i_upd_valid && i_upd.load;
  assign upd_placed = upd_load && (i_chan_cfg[i_upd_slot].signal_type == SIG_L2C);
  assign source[LOAD] = i_upd.phase;
  assign advance[LOAD] = '0;
  assign sixteenths[LOAD] = i_upd.step ? i_upd.step_sixteenths : 8'sd0;
  assign source[STEP] = i_step_phase;
  assign advance[STEP] = SUM_W'({i_step_phase.code_rate, L2C_STEP_LEAD_W'(0)});
  assign sixteenths[STEP] = i_step_sixteenths;

  always_comb begin
    logic signed [SUM_W-32:0] doubled;
    for (int k = 0; k < 2; k++) begin
      sum[k] = $signed({{(SUM_W - 32) {1'b0}}, source[k].code_frac}) + $signed(advance[k]) +
          $signed({{(SUM_W - 36) {sixteenths[k][7]}}, sixteenths[k], 28'd0});
      doubled = $signed({sum[k][SUM_W-1], sum[k][SUM_W-1:32]}) +
          $signed({{(SUM_W - 32) {1'b0}}, source[k].chip[0]});
      plan[k].cm_base = (CHIP_W - 1)'(source[k].chip >> 1);
      plan[k].cl_base = source[k].cl_count;
      plan[k].delta = DELTA_W'(doubled >>> 1);
    end
  end

  // PER-SLOT REQUESTS AND RESULTS
  logic      [ SLOTS-1:0][      1:0] want_r;
  logic      [ SLOTS-1:0][      1:0] done_r;
  logic      [ SLOTS-1:0][GEN_W-1:0] gen_r;
  plan_t     [ SLOTS-1:0]            plan_r;

  // REQUEST ARBITER, LOWEST SLOT FIRST
  logic                              req_valid;
  logic                              req_ready;
  logic      [SLOT_W-1:0]            req_slot;
  logic                              req_which;
  chan_cfg_t                         req_cfg;
  plan_t                             req_plan;

  always_comb begin
    req_valid = 1'b0;
    req_slot  = '0;
    req_which = 1'b0;
    for (int s = int'(SLOTS) - 1; s >= 0; s--) begin
      for (int w = 1; w >= 0; w--) begin
        if (want_r[s][w]) begin
          req_valid = 1'b1;
          req_slot  = SLOT_W'(s);
          req_which = w[0];
        end
      end
    end
  end

  assign req_cfg  = i_chan_cfg[req_slot];
  assign req_plan = plan_r[req_slot];

  // JUMP ENGINE
  logic             rsp_valid;
  logic [     31:0] rsp_state;
  logic [     19:0] rsp_position;
  logic [TAG_W-1:0] rsp_tag;

  mls_lfsr_jump #(
      .TAG_W(TAG_W)
  ) u_jump (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_req_valid   (req_valid),
      .o_req_ready   (req_ready),
      .i_req_taps    (req_which ? req_cfg.cl_taps : req_cfg.cm_taps),
      .i_req_init    (req_which ? req_cfg.cl_init : req_cfg.cm_init),
      .i_req_length  (req_which ? req_cfg.cl_len : 20'(req_cfg.code_len)),
      .i_req_base    (req_which ? req_plan.cl_base : 20'(req_plan.cm_base)),
      .i_req_delta   (21'(req_plan.delta)),
      .i_req_tag     ({gen_r[req_slot], req_which, req_slot}),
      .o_rsp_valid   (rsp_valid),
      .o_rsp_state   (rsp_state),
      .o_rsp_position(rsp_position),
      .o_rsp_tag     (rsp_tag)
  );

  logic [SLOT_W-1:0] rsp_slot;
  logic              rsp_which;
  logic [ GEN_W-1:0] rsp_gen;
  logic              rsp_current;

  assign rsp_slot    = rsp_tag[SLOT_W-1:0];
  assign rsp_which   = rsp_tag[SLOT_W];
  assign rsp_gen     = rsp_tag[TAG_W-1-:GEN_W];
  assign rsp_current = rsp_valid && (rsp_gen == gen_r[rsp_slot]);

  // RESULT RAMS, READ ONE CYCLE AHEAD OF THE APPLY STAGE
  result_t cm_result;
  result_t cl_result;

  mls_ram_1r1w #(
      .WORDS(SLOTS),
      .WIDTH($bits(result_t))
  ) u_cm_ram (
      .i_clk  (i_clk),
      .i_we   (rsp_current && (rsp_which == 1'(CM))),
      .i_waddr(rsp_slot),
      .i_wdata({rsp_state, rsp_position}),
      .i_re   (1'b1),
      .i_raddr(i_early_slot),
      .o_rdata(cm_result)
  );

  mls_ram_1r1w #(
      .WORDS(SLOTS),
      .WIDTH($bits(result_t))
  ) u_cl_ram (
      .i_clk  (i_clk),
      .i_we   (rsp_current && (rsp_which == 1'(CL))),
      .i_waddr(rsp_slot),
      .i_wdata({rsp_state, rsp_position}),
      .i_re   (1'b1),
      .i_raddr(i_early_slot),
      .o_rdata(cl_result)
  );

  // A result counts as done one cycle after its write, because a read of the slot in the cycle of
  // the write still returns the old word.
  logic              written_r;
  logic [SLOT_W-1:0] written_slot_r;
  logic              written_which_r;
  logic [ GEN_W-1:0] written_gen_r;
  logic              written_current;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      written_r <= 1'b0;
    end else begin
      written_r <= rsp_current;
    end
  end

  always_ff @(posedge i_clk) begin
    written_slot_r  <= rsp_slot;
    written_which_r <= rsp_which;
    written_gen_r   <= rsp_gen;
  end

  assign written_current = written_r && (written_gen_r == gen_r[written_slot_r]);

  // REGISTER UPDATE
  // A new update for a slot moves its generation on, so that answers to the update it replaces
  // are dropped.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      want_r <= '0;
      done_r <= '0;
      gen_r  <= '0;
    end else begin
      if (req_valid && req_ready) begin
        want_r[req_slot][req_which] <= 1'b0;
      end
      if (written_current) begin
        done_r[written_slot_r][written_which_r] <= 1'b1;
      end
      if (i_step_valid) begin
        want_r[i_step_slot] <= 2'b11;
        done_r[i_step_slot] <= 2'b00;
      end
      // A set with new code fields places a pending load again, and drops the answers of the old
      // set, so the load is ready only under the set in force.
      for (int s = 0; s < int'(SLOTS); s++) begin
        if (i_code_change[s] && i_load_pending[s]) begin
          gen_r[s]  <= gen_r[s] + GEN_W'(1);
          want_r[s] <= (i_chan_cfg[s].signal_type == SIG_L2C) ? 2'b11 : 2'b00;
          done_r[s] <= 2'b00;
        end
      end
      if (i_upd_valid) begin
        gen_r[i_upd_slot]  <= gen_r[i_upd_slot] + GEN_W'(1);
        want_r[i_upd_slot] <= upd_placed ? 2'b11 : 2'b00;
        done_r[i_upd_slot] <= 2'b00;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_step_valid) begin
      plan_r[i_step_slot] <= plan[STEP];
    end
    if (upd_load) begin
      plan_r[i_upd_slot] <= plan[LOAD];
    end
  end

  // READ PORT
  assign o_ready       = done_r[i_read_slot] == 2'b11;
  assign o_cm_state    = cm_result.state;
  assign o_cl_state    = cl_result.state;
  assign o_cl_count    = cl_result.position;
  assign o_cm_position = cm_result.position;

  logic unused_bits;
  assign unused_bits = ^{i_upd, i_step_phase, sum[0][31:0], sum[1][31:0], req_cfg};

  // ASSERTIONS
`ifndef SYNTHESIS
  property p_step_on_l2c;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_step_valid |-> (i_chan_cfg[i_step_slot].signal_type == SIG_L2C);
  endproperty
  a_step_on_l2c :
  assert property (p_step_on_l2c);

  property p_response_for_want;
    @(posedge i_clk) disable iff (!i_rst_n) rsp_current |-> !want_r[rsp_slot][rsp_which];
  endproperty
  a_response_for_want :
  assert property (p_response_for_want);
`endif

endmodule

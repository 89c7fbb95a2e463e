// LFSR jump engine: places a programmable generator at an absolute position from its initial state.
module mls_lfsr_jump
  import mls_pkg::*;
#(
    parameter int unsigned TAG_W = 8
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_req_valid,
    output logic                    o_req_ready,
    input  logic        [     31:0] i_req_taps,
    input  logic        [     31:0] i_req_init,
    input  logic        [     19:0] i_req_length,
    input  logic        [     19:0] i_req_base,
    input  logic signed [     20:0] i_req_delta,
    input  logic        [TAG_W-1:0] i_req_tag,
    output logic                    o_rsp_valid,
    output logic        [     31:0] o_rsp_state,
    output logic        [     19:0] o_rsp_position,
    output logic        [TAG_W-1:0] o_rsp_tag
);

  localparam int unsigned STAGES = JUMP_STAGES;  // matrices for 2^0 .. 2^19 steps
  localparam int unsigned GROUPS = 4;  // RAM words per matrix, one per bank
  localparam int unsigned GROUP_COLS = 8;  // columns per word
  localparam int unsigned UNITS = 4;
  localparam int unsigned SETS = 2;
  localparam int unsigned WORD_W = GROUP_COLS * 32;
  localparam int unsigned BANK_WORDS = SETS * STAGES;
  localparam int unsigned ADDR_W = $clog2(BANK_WORDS);
  localparam int unsigned STAGE_W = 5;
  localparam int unsigned GROUP_W = 2;
  localparam int unsigned UNIT_W = 2;
  localparam int unsigned STEP_W = 5;
  localparam int unsigned SQUARE_STEPS = GROUPS * GROUPS;  // four output groups of four source groups

  typedef logic [GROUP_COLS-1:0][31:0] group_t;
  typedef logic [GROUPS-1:0][GROUP_COLS-1:0][31:0] matrix_t;  // [g][k] is column 8g + k

  // BALANCED TREE OF THE SELECTED COLUMNS
  function automatic logic [31:0] group_product(input group_t columns,
                                                input logic [GROUP_COLS-1:0] select);
    logic [3:0][31:0] level1;
    logic [1:0][31:0] level2;
    for (int k = 0; k < 4; k++) begin
      level1[k] = (select[2*k] ? columns[2*k] : 32'd0) ^ (select[2*k+1] ? columns[2*k+1] : 32'd0);
    end
    level2[0] = level1[0] ^ level1[1];
    level2[1] = level1[2] ^ level1[3];
    return level2[0] ^ level2[1];
  endfunction

  function automatic logic [ADDR_W-1:0] matrix_addr(input logic set,
                                                    input logic [STAGE_W-1:0] stage);
    return (set ? ADDR_W'(STAGES) : ADDR_W'(0)) + ADDR_W'(stage);
  endfunction

  // MATRIX BANKS
  logic   [GROUPS-1:0]             bank_en;
  logic   [GROUPS-1:0]             bank_we;
  logic   [GROUPS-1:0][ADDR_W-1:0] bank_addr;
  group_t [GROUPS-1:0]             bank_wdata;
  group_t [GROUPS-1:0]             bank_rdata;

  for (genvar b = 0; b < int'(GROUPS); b++) begin : g_bank
    mls_ram_1p #(
        .WORDS(BANK_WORDS),
        .WIDTH(WORD_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (bank_en[b]),
        .i_we   (bank_we[b]),
        .i_addr (bank_addr[b]),
        .i_wdata(bank_wdata[b]),
        .o_rdata(bank_rdata[b])
    );
  end

  // TAP SETS
  logic        [ SETS-1:0][31:0] set_taps_r;
  logic        [ SETS-1:0]       set_valid_r;
  logic                          set_recent_r;  // set of the last dispatch or build
  logic        [ SETS-1:0]       set_match;
  logic                          head_hit;
  logic                          head_set;
  logic                          victim;

  // HEAD REQUEST
  logic                          head_valid_r;
  logic        [     31:0]       head_taps_r;
  logic        [     31:0]       head_init_r;
  logic        [     19:0]       head_length_r;
  logic        [     19:0]       head_base_r;
  logic signed [     20:0]       head_delta_r;
  logic        [TAG_W-1:0]       head_tag_r;
  logic signed [     21:0]       head_sum;
  logic        [     19:0]       head_position;
  logic                          accept;
  logic                          dispatch;

  assign o_req_ready = !head_valid_r;
  assign accept      = i_req_valid && o_req_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_valid_r <= 1'b0;
    end else if (accept) begin
      head_valid_r <= 1'b1;
    end else if (dispatch) begin
      head_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      head_taps_r   <= i_req_taps;
      head_init_r   <= i_req_init;
      head_length_r <= i_req_length;
      head_base_r   <= i_req_base;
      head_delta_r  <= i_req_delta;
      head_tag_r    <= i_req_tag;
    end
  end

  // p = (c + d) mod K with |d| < K needs one correction at most. The three sums run in parallel
  // and the signs pick one. The position gets a cycle of its own before the head can dispatch,
  // because the adders and the unit write fan-out do not fit one cycle together.
  logic signed [21:0] head_plus;
  logic signed [21:0] head_minus;
  logic        [19:0] head_position_r;
  logic               head_placed_r;

  assign head_sum = $signed({2'b00, head_base_r}) + 22'(head_delta_r);
  assign head_plus = $signed(
      {2'b00, head_base_r}
  ) + 22'(head_delta_r) + $signed(
      {2'b00, head_length_r}
  );
  assign head_minus = $signed(
      {2'b00, head_base_r}
  ) + 22'(head_delta_r) - $signed(
      {2'b00, head_length_r}
  );

  always_comb begin
    if (head_sum < 0) begin
      head_position = head_plus[19:0];
    end else if (head_minus >= 0) begin
      head_position = head_minus[19:0];
    end else begin
      head_position = head_sum[19:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_placed_r <= 1'b0;
    end else begin
      head_placed_r <= head_valid_r && !dispatch;
    end
  end

  always_ff @(posedge i_clk) begin
    head_position_r <= head_position;
  end

  logic unused_bits;
  assign unused_bits = ^{head_plus[21:20], head_minus[20], head_sum[20]};

  for (genvar s = 0; s < int'(SETS); s++) begin : g_match
    assign set_match[s] = set_valid_r[s] && (set_taps_r[s] == head_taps_r);
  end

  assign head_hit = set_match != '0;
  assign head_set = set_match[1];
  assign victim   = !set_valid_r[0] ? 1'b0 : !set_valid_r[1] ? 1'b1 : !set_recent_r;

  // UNIT SCHEDULE
  // Unit u reads bank (phase - u) mod 4, so the four units never meet on a bank.
  logic [UNIT_W-1:0]              phase_r;
  logic [ UNITS-1:0]              unit_active_r;
  logic [ UNITS-1:0]              unit_set_r;
  logic [ UNITS-1:0][STAGE_W-1:0] unit_stage_r;
  logic [ UNITS-1:0][       19:0] unit_position_r;
  logic [ UNITS-1:0][  TAG_W-1:0] unit_tag_r;
  logic [ UNITS-1:0][       31:0] unit_vector_r;
  logic [ UNITS-1:0][       31:0] unit_acc_r;
  logic [ UNITS-1:0]              read_valid_r;
  logic [ UNITS-1:0][GROUP_W-1:0] read_group_r;
  logic [ UNITS-1:0]              read_bit_r;
  logic [ UNITS-1:0]              read_last_r;
  logic [ UNITS-1:0][GROUP_W-1:0] unit_group;
  logic [ UNITS-1:0]              unit_bit;
  logic [UNIT_W-1:0]              next_unit;
  logic                           next_unit_free;
  logic                           units_idle;
  logic                           build_active_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= '0;
    end else begin
      phase_r <= phase_r + UNIT_W'(1);
    end
  end

  for (genvar u = 0; u < int'(UNITS); u++) begin : g_unit_group
    assign unit_group[u] = GROUP_W'(phase_r - UNIT_W'(u));
    assign unit_bit[u]   = |({12'd0, unit_position_r[u]} & (32'd1 << unit_stage_r[u]));
  end

  assign next_unit      = phase_r + UNIT_W'(1);
  assign next_unit_free = !unit_active_r[next_unit] && !read_valid_r[next_unit];
  assign units_idle     = (unit_active_r == '0) && (read_valid_r == '0);
  assign dispatch       = head_placed_r && head_hit && next_unit_free && !build_active_r;

  // UNIT PRODUCTS
  logic [UNITS-1:0][31:0] unit_sum;

  always_comb begin
    group_t word;
    for (int u = 0; u < int'(UNITS); u++) begin
      word = bank_rdata[read_group_r[u]];
      unit_sum[u] = unit_acc_r[u] ^
          group_product(word, unit_vector_r[u][GROUP_COLS*read_group_r[u]+:GROUP_COLS]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unit_active_r <= '0;
      read_valid_r  <= '0;
    end else begin
      for (int u = 0; u < int'(UNITS); u++) begin
        read_valid_r[u] <= unit_active_r[u];
        if (dispatch && (next_unit == UNIT_W'(u))) begin
          unit_active_r[u] <= 1'b1;
        end else if (unit_active_r[u] && (unit_group[u] == GROUP_W'(GROUPS - 1))
                     && (unit_stage_r[u] == STAGE_W'(STAGES - 1))) begin
          unit_active_r[u] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int u = 0; u < int'(UNITS); u++) begin
      if (unit_active_r[u]) begin
        read_group_r[u] <= unit_group[u];
        read_bit_r[u] <= unit_bit[u];
        read_last_r[u]  <= (unit_group[u] == GROUP_W'(GROUPS - 1))
                        && (unit_stage_r[u] == STAGE_W'(STAGES - 1));
      end

      if (dispatch && (next_unit == UNIT_W'(u))) begin
        unit_set_r[u]      <= head_set;
        unit_stage_r[u]    <= '0;
        unit_position_r[u] <= head_position_r;
        unit_tag_r[u]      <= head_tag_r;
        unit_vector_r[u]   <= head_init_r;
        unit_acc_r[u]      <= '0;
      end else begin
        if (unit_active_r[u] && (unit_group[u] == GROUP_W'(GROUPS - 1))) begin
          unit_stage_r[u] <= unit_stage_r[u] + STAGE_W'(1);
        end
        if (read_valid_r[u]) begin
          if (read_group_r[u] == GROUP_W'(GROUPS - 1)) begin
            unit_acc_r[u] <= '0;
            if (read_bit_r[u]) begin
              unit_vector_r[u] <= unit_sum[u];
            end
          end else begin
            unit_acc_r[u] <= unit_sum[u];
          end
        end
      end
    end
  end

  // RESPONSE
  logic              finish;
  logic [UNIT_W-1:0] finish_unit;

  always_comb begin
    finish      = 1'b0;
    finish_unit = '0;
    for (int u = 0; u < int'(UNITS); u++) begin
      if (read_valid_r[u] && read_last_r[u]) begin
        finish      = 1'b1;
        finish_unit = UNIT_W'(u);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_rsp_valid <= 1'b0;
    end else begin
      o_rsp_valid <= finish;
    end
  end

  always_ff @(posedge i_clk) begin
    if (finish) begin
      o_rsp_state <= read_bit_r[finish_unit] ? unit_sum[finish_unit] : unit_vector_r[finish_unit];
      o_rsp_position <= unit_position_r[finish_unit];
      o_rsp_tag <= unit_tag_r[finish_unit];
    end
  end

  // MATRIX BUILD
  // A build waits until no unit reads the banks, then writes the companion matrix and squares it
  // 19 times. Each square is read back into the source register, because the source is still in
  // use while the new matrix is written.
  logic                  build_set_r;
  logic                  build_first_r;
  logic    [STAGE_W-1:0] build_stage_r;
  logic    [ STEP_W-1:0] build_step_r;
  logic    [       31:0] build_taps_r;
  matrix_t               source_r;
  group_t                square_acc_r;
  group_t                square_sum;
  matrix_t               companion;
  logic                  build_start;
  logic    [GROUP_W-1:0] square_out;
  logic    [GROUP_W-1:0] square_in;
  logic                  square_step;
  logic                  square_write;
  logic                  readback;
  logic                  readback_load;
  logic                  last_square;

  assign build_start   = head_valid_r && !head_hit && units_idle && !build_active_r;
  assign square_out    = build_step_r[3:2];
  assign square_in     = build_step_r[1:0];
  assign square_step   = build_active_r && !build_first_r && (build_step_r < STEP_W'(SQUARE_STEPS));
  assign square_write  = square_step && (square_in == GROUP_W'(GROUPS - 1));
  assign last_square   = build_stage_r == STAGE_W'(STAGES - 2);
  assign readback      = build_active_r && (build_step_r == STEP_W'(SQUARE_STEPS)) && !last_square;
  assign readback_load = build_active_r && (build_step_r == STEP_W'(SQUARE_STEPS + 1));

  always_comb begin
    for (int j = 0; j < 32; j++) begin
      companion[j/GROUP_COLS][j%GROUP_COLS] = (j == 0) ? build_taps_r : (32'd1 << (j - 1));
    end
  end

  // column 8o + k of the square is the source times source column 8o + k
  always_comb begin
    for (int k = 0; k < int'(GROUP_COLS); k++) begin
      square_sum[k] = square_acc_r[k] ^ group_product(
          source_r[square_in], source_r[square_out][k][GROUP_COLS*square_in+:GROUP_COLS]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      build_active_r <= 1'b0;
      set_valid_r    <= '0;
      set_recent_r   <= 1'b0;
    end else begin
      if (build_start) begin
        build_active_r      <= 1'b1;
        set_valid_r[victim] <= 1'b0;
      end else if (build_active_r && last_square && (build_step_r == STEP_W'(SQUARE_STEPS))) begin
        build_active_r           <= 1'b0;
        set_valid_r[build_set_r] <= 1'b1;
        set_recent_r             <= build_set_r;
      end
      if (dispatch) begin
        set_recent_r <= head_set;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (build_start) begin
      build_set_r        <= victim;
      build_first_r      <= 1'b1;
      build_stage_r      <= '0;
      build_step_r       <= '0;
      build_taps_r       <= head_taps_r;
      set_taps_r[victim] <= head_taps_r;
    end else if (build_active_r) begin
      if (build_first_r) begin
        build_first_r <= 1'b0;
        source_r      <= companion;
      end else if (readback_load) begin
        source_r      <= bank_rdata;
        build_stage_r <= build_stage_r + STAGE_W'(1);
        build_step_r  <= '0;
      end else begin
        build_step_r <= build_step_r + STEP_W'(1);
      end
    end
    if (build_first_r) begin
      square_acc_r <= '0;
    end else if (square_step) begin
      for (int k = 0; k < int'(GROUP_COLS); k++) begin
        square_acc_r[k] <= square_write ? 32'd0 : square_sum[k];
      end
    end
  end

  // BANK PORTS
  always_comb begin
    for (int b = 0; b < int'(GROUPS); b++) begin
      logic [UNIT_W-1:0] reader;
      reader        = UNIT_W'(phase_r - UNIT_W'(b));
      bank_en[b]    = unit_active_r[reader] && unit_bit[reader];
      bank_we[b]    = 1'b0;
      bank_addr[b]  = matrix_addr(unit_set_r[reader], unit_stage_r[reader]);
      bank_wdata[b] = square_sum;
      if (build_active_r) begin
        bank_en[b] = 1'b0;
        if (build_first_r) begin
          bank_en[b]    = 1'b1;
          bank_we[b]    = 1'b1;
          bank_addr[b]  = matrix_addr(build_set_r, '0);
          bank_wdata[b] = companion[b];
        end else if (square_write && (square_out == GROUP_W'(b))) begin
          bank_en[b]   = 1'b1;
          bank_we[b]   = 1'b1;
          bank_addr[b] = matrix_addr(build_set_r, build_stage_r + STAGE_W'(1));
        end else if (readback) begin
          bank_en[b]   = 1'b1;
          bank_addr[b] = matrix_addr(build_set_r, build_stage_r + STAGE_W'(1));
        end
      end

      // The unit and build registers hold no cleared value until the first reset edge, so their
      // address can point past the bank. Keep the banks off while reset is asserted.
      if (!i_rst_n) begin
        bank_en[b] = 1'b0;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  localparam int unsigned TRACK_DEPTH = 8;
  localparam int unsigned TRACK_W = 3;

  logic [TRACK_DEPTH-1:0][TAG_W-1:0] track_tag_r;
  logic [TRACK_DEPTH-1:0][     31:0] track_age_r;
  logic [    TRACK_W-1:0]            track_head_r;
  logic [    TRACK_W-1:0]            track_tail_r;
  logic [      TRACK_W:0]            outstanding_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_head_r  <= '0;
      track_tail_r  <= '0;
      outstanding_r <= '0;
    end else begin
      if (outstanding_r != '0) begin
        for (int k = 0; k < int'(TRACK_DEPTH); k++) begin
          track_age_r[k] <= track_age_r[k] + 32'd1;
        end
      end
      if (accept) begin
        track_tag_r[track_tail_r] <= i_req_tag;
        track_age_r[track_tail_r] <= 32'd1;
        track_tail_r              <= track_tail_r + TRACK_W'(1);
      end
      if (o_rsp_valid) begin
        track_head_r <= track_head_r + TRACK_W'(1);
      end
      outstanding_r <= outstanding_r + (TRACK_W + 1)'(accept) - (TRACK_W + 1)'(o_rsp_valid);
    end
  end

  property p_response_requested;
    @(posedge i_clk) disable iff (!i_rst_n) o_rsp_valid |-> (outstanding_r != '0);
  endproperty
  a_response_requested :
  assert property (p_response_requested);

  property p_response_in_order;
    @(posedge i_clk) disable iff (!i_rst_n) o_rsp_valid |-> (o_rsp_tag == track_tag_r[track_head_r]);
  endproperty
  a_response_in_order :
  assert property (p_response_in_order);

  property p_latency_bound;
    @(posedge i_clk) disable iff (!i_rst_n)
      (outstanding_r != '0) |-> (track_age_r[track_head_r] <= JUMP_LATENCY_MAX);
  endproperty
  a_latency_bound :
  assert property (p_latency_bound);

  property p_outstanding_bound;
    @(posedge i_clk) disable iff (!i_rst_n) outstanding_r <= (TRACK_W + 1)'(UNITS + 1);
  endproperty
  a_outstanding_bound :
  assert property (p_outstanding_bound);

  property p_request_in_range;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_req_valid |-> (i_req_length != '0) && (i_req_base < i_req_length)
                   && ((i_req_delta < 0 ? -32'(i_req_delta) : 32'(i_req_delta)) < 32'(i_req_length));
  endproperty
  a_request_in_range :
  assert property (p_request_in_range);

  property p_one_finish;
    @(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        read_valid_r & read_last_r
    );
  endproperty
  a_one_finish :
  assert property (p_one_finish);

  property p_build_exclusive;
    @(posedge i_clk) disable iff (!i_rst_n) build_active_r |-> units_idle;
  endproperty
  a_build_exclusive :
  assert property (p_build_exclusive);

  // An idle unit holds its read stage.
  for (genvar u = 0; u < int'(UNITS); u++) begin : g_idle_hold
    property p_read_held;
      @(posedge i_clk) disable iff (!i_rst_n) !unit_active_r[u] |=> $stable(
          {read_group_r[u], read_bit_r[u], read_last_r[u]}
      );
    endproperty
    a_read_held :
    assert property (p_read_held);
  end
`endif

endmodule

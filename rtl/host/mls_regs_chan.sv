// Channel shadow sets, their commit and apply, start registers and channel commands.
module mls_regs_chan
  import mls_pkg::*;
  import mls_host_pkg::*;
#(
    parameter int unsigned CHANNELS = 32
) (
    input logic   i_clk,
    input logic   i_rst_n,
    input stime_t i_time,

    // REGISTER ACCESS
    input  logic         i_acc_valid,
    input  logic         i_acc_write,
    input  chan_t        i_acc_channel,
    input  logic  [ 6:0] i_acc_offset,
    input  logic  [31:0] i_acc_wdata,
    input  logic  [ 3:0] i_acc_wstrb,
    output logic         o_acc_done,
    output logic         o_acc_error,
    output logic  [31:0] o_acc_rdata,

    // DUMP BOUNDARIES AND STATE
    input logic                     i_boundary_valid [   LANES],
    input logic        [SLOT_W-1:0] i_boundary_slot  [   LANES],
    input stime_t                   i_boundary_sample[   LANES],
    input chan_state_e              i_chan_state     [CHANNELS],

    // SETS REPLACED AT A DUMP BOUNDARY
    input  logic                         i_prior_release,
    input  chan_t                        i_prior_channel,
    output chan_cfg_t                    o_prior_cfg    [CHANNELS],
    output logic                         o_prior_valid  [CHANNELS],
    output logic      [SET_SAMPLE_W-1:0] o_prior_sample [CHANNELS],

    // OUTPUTS
    output chan_cfg_t o_chan_cfg [CHANNELS],
    output logic      o_code_change [CHANNELS],
    output logic      o_cmd_valid,
    output chan_cmd_t o_cmd
);

  localparam int unsigned LANE_CHANNELS = CHANNELS / LANES;
  localparam int unsigned START_WORDS = 8;  // seven used, eight per channel for the address
  localparam int unsigned START_RAM_WORDS = CHANNELS * START_WORDS;
  localparam int unsigned START_ADDR_W = $clog2(START_RAM_WORDS);
  localparam int unsigned START_USED = 7;
  localparam int unsigned INDEX_W = $clog2(CHANNELS);
  localparam int unsigned CHANNEL_SLOTS = 1 << INDEX_W;
  localparam int unsigned START_SLOTS = 1 << START_ADDR_W;
  localparam int unsigned BANK_CHANNELS = CHANNEL_SLOTS / 2;

  localparam logic [6:0] OFS_CL_LEN = 7'h20;
  localparam logic [6:0] OFS_COMMIT = 7'h30;
  localparam logic [6:0] OFS_CMD = 7'h34;
  localparam logic [6:0] OFS_STATE = 7'h38;
  localparam logic [6:0] OFS_START_FIRST = 7'h40;
  localparam logic [6:0] OFS_START_LAST = 7'h58;

  // START REGISTER WORDS IN RAM
  localparam logic [2:0] START_CARR_RATE = 3'd0;
  localparam logic [2:0] START_CODE_RATE = 3'd1;
  localparam logic [2:0] START_CHIP = 3'd2;
  localparam logic [2:0] START_CODE_FRAC = 3'd3;
  localparam logic [2:0] START_EPOCH = 3'd4;
  localparam logic [2:0] START_CARR_FRAC = 3'd5;
  localparam logic [2:0] START_CL = 3'd6;

  // SHADOW AND APPLIED SETS
  // The shadow sets are kept in two banks, even and odd channels, so neither array passes the
  // 4,096-bit limit for register arrays at 32 channels.
  chan_cfg_t shadow_even_r[BANK_CHANNELS];
  chan_cfg_t shadow_odd_r[BANK_CHANNELS];
  chan_cfg_t applied_r[CHANNELS];
  logic [CHANNELS-1:0] frozen_r;
  stime_t stamp_r[CHANNELS];

  // PRIOR SETS
  // The loop engine runs a dump's program on the set in force during its integration, so the
  // fields it reads are kept from the set that a boundary replaced until that boundary's dump
  // has started its program. The other fields stay 0.
  chan_cfg_t prior_r[CHANNELS];
  logic [CHANNELS-1:0] prior_valid_r;
  logic [SET_SAMPLE_W-1:0] prior_sample_r[CHANNELS];

  // READ VIEWS
  chan_cfg_t shadow_view[CHANNEL_SLOTS];
  logic [CHANNEL_SLOTS-1:0] frozen_view;
  stime_t stamp_view[CHANNEL_SLOTS];
  chan_state_e state_view[CHANNEL_SLOTS];
  logic [START_SLOTS-1:0] written_view;

  // BOUNDARY PIPELINE
  logic bnd_valid_r[LANES];
  logic [INDEX_W-1:0] bnd_channel_r[LANES];
  stime_t bnd_sample_r[LANES];
  logic [CHANNELS-1:0] apply;
  logic [CHANNELS-1:0] apply_boundary;
  logic [CHANNELS-1:0] prior_release;
  logic [CHANNELS-1:0] code_change_r;

  // ACCESS DECODE
  logic in_range;
  logic [INDEX_W-1:0] acc_index;
  logic is_shadow;
  logic is_start;
  logic [3:0] shadow_index;
  logic [31:0] shadow_old;
  logic [31:0] shadow_merged;
  logic signal_bad;  // CFG write of the reserved signal code
  logic shadow_write;
  logic commit_write;
  logic cmd_write;
  logic [1:0] cmd_op;

  // START REGISTER SEQUENCER
  chan_seq_e seq_r;
  chan_seq_e seq_nxt;
  logic [2:0] seq_word_r;
  logic [2:0] seq_word_nxt;
  logic [INDEX_W-1:0] seq_channel_r;
  logic [2:0] seq_index_r;
  logic [31:0] seq_wdata_r;
  logic [3:0] seq_wstrb_r;
  logic seq_cmd_r;  // read data of the previous cycle belongs to a command
  logic [2:0] seq_rd_word_r;
  logic [START_USED-1:0][31:0] cmd_words_r;
  stime_t cmd_stamp_r;
  logic ram_en;
  logic ram_we;
  logic [START_ADDR_W-1:0] ram_addr;
  logic [31:0] ram_wdata;
  logic [31:0] ram_rdata;
  logic [31:0] ram_value;
  logic [START_RAM_WORDS-1:0] written_r;  // the RAM is not reset, so unwritten words read 0
  logic ram_known_r;

  // RESPONSE
  logic done_r;
  logic done_nxt;
  logic error_r;
  logic error_nxt;
  logic [31:0] rdata_r;
  logic [31:0] rdata_nxt;

  // COMMAND OUTPUT
  logic cmd_valid_r;
  chan_cmd_t cmd_r;
  chan_cmd_t cmd_nxt;
  logic [5:0] chip_mod33;

  // SHADOW WORD VIEWS
  function automatic logic [31:0] shadow_word(chan_cfg_t cfg, logic [3:0] index);
    logic [31:0] word;
    word = '0;
    unique case (index)
      4'd0: begin
        word[0]     = cfg.signal_type[0];
        word[19]    = cfg.signal_type[1];
        word[1]     = cfg.band;
        word[5:2]   = cfg.arm_s1;
        word[10:6]  = cfg.arm_s2;
        word[12:11] = cfg.profile;
        word[13]    = cfg.auto_handover;
        word[18:14] = cfg.pair;
      end
      4'd1: word[CHIP_W-1:0] = cfg.code_len;
      4'd2: word[CHIP_W-1:0] = cfg.dump_chips;
      4'd3: word[10:0] = cfg.sec_len;
      4'd4: word = cfg.cm_taps;
      4'd5: word = cfg.cm_init;
      4'd6: word = cfg.cl_taps;
      4'd7: word = cfg.cl_init;
      4'd8: word[19:0] = cfg.cl_len;
      default: word = '0;
    endcase
    return word;
  endfunction

  function automatic chan_cfg_t shadow_put(chan_cfg_t cfg, logic [3:0] index, logic [31:0] word);
    chan_cfg_t next;
    next = cfg;
    unique case (index)
      4'd0: begin
        next.signal_type   = signal_e'({word[19], word[0]});
        next.band          = band_e'(word[1]);
        next.arm_s1        = word[5:2];
        next.arm_s2        = word[10:6];
        next.profile       = word[12:11];
        next.auto_handover = word[13];
        next.pair          = word[18:14];
      end
      4'd1: next.code_len = word[CHIP_W-1:0];
      4'd2: next.dump_chips = word[CHIP_W-1:0];
      4'd3: next.sec_len = word[10:0];
      4'd4: next.cm_taps = word;
      4'd5: next.cm_init = word;
      4'd6: next.cl_taps = word;
      4'd7: next.cl_init = word;
      4'd8: next.cl_len = word[19:0];
      default: next = cfg;
    endcase
    return next;
  endfunction

  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [3:0] strb);
    logic [31:0] word;
    for (int b = 0; b < 4; b++) begin
      word[8*b+:8] = strb[b] ? data[8*b+:8] : old[8*b+:8];
    end
    return word;
  endfunction

  function automatic logic [31:0] start_mask(logic [2:0] index);
    unique case (index)
      START_CHIP:  return 32'((1 << CHIP_W) - 1);
      START_EPOCH: return 32'((1 << EPOCH_W) - 1);
      START_CL:    return 32'((1 << CL_COUNT_W) - 1);
      default:     return '1;
    endcase
  endfunction

  // CHANNEL READ VIEWS
  // Spare channel index values read as an idle, unfrozen channel, so every read by index stays
  // inside its array when CHANNELS is not a power of two.
  for (genvar c = 0; c < CHANNEL_SLOTS; c++) begin : g_view
    if (c < CHANNELS) begin : g_channel
      if (c % 2 == 0) begin : g_even
        assign shadow_view[c] = shadow_even_r[c/2];
      end else begin : g_odd
        assign shadow_view[c] = shadow_odd_r[c/2];
      end
      assign frozen_view[c] = frozen_r[c];
      assign stamp_view[c]  = stamp_r[c];
      assign state_view[c]  = i_chan_state[c];
    end else begin : g_spare
      assign shadow_view[c] = '0;
      assign frozen_view[c] = 1'b0;
      assign stamp_view[c]  = '0;
      assign state_view[c]  = ST_IDLE;
    end
  end

  assign written_view = START_SLOTS'(written_r);

  // ACCESS DECODE
  assign in_range = (32'(i_acc_channel) < CHANNELS);
  assign acc_index = INDEX_W'(i_acc_channel);
  assign is_shadow = (i_acc_offset <= OFS_CL_LEN);
  assign is_start = (i_acc_offset >= OFS_START_FIRST) && (i_acc_offset <= OFS_START_LAST);
  assign shadow_index = i_acc_offset[5:2];
  assign shadow_old = shadow_word(shadow_view[acc_index], shadow_index);
  assign shadow_merged = merge(shadow_old, i_acc_wdata, i_acc_wstrb);
  assign cmd_op = i_acc_wdata[1:0];

  // Signal code 3 is reserved, so a CFG write that would store it is refused.
  assign signal_bad = (shadow_index == 4'd0) && shadow_merged[19] && shadow_merged[0];
  assign shadow_write  = i_acc_valid && i_acc_write && in_range && is_shadow &&
                         !frozen_view[acc_index] && !signal_bad;
  assign commit_write  = i_acc_valid && i_acc_write && in_range &&
                         (i_acc_offset == OFS_COMMIT) && i_acc_wstrb[0] && i_acc_wdata[0] &&
                         !frozen_view[acc_index];
  assign cmd_write     = i_acc_valid && i_acc_write && in_range && (i_acc_offset == OFS_CMD) &&
                         i_acc_wstrb[0];

  // ONE-CYCLE RESPONSES
  always_comb begin
    done_nxt  = 1'b0;
    error_nxt = 1'b0;
    rdata_nxt = '0;
    if (i_acc_valid && !(in_range && is_start) &&
        !(cmd_write && (chan_cmd_e'(cmd_op) == CMD_START))) begin
      done_nxt = 1'b1;
      if (!in_range) begin
        error_nxt = 1'b1;
      end else if (is_shadow) begin
        if (i_acc_write) begin
          error_nxt = frozen_view[acc_index] || signal_bad;
        end else begin
          rdata_nxt = shadow_old;
        end
      end else begin
        unique case (i_acc_offset)
          OFS_COMMIT: rdata_nxt = {31'd0, frozen_view[acc_index]};
          OFS_CMD:    rdata_nxt = '0;
          OFS_STATE:  rdata_nxt = {29'd0, state_view[acc_index]};
          default:    error_nxt = 1'b1;
        endcase
      end
    end
  end

  // START REGISTERS AND COMMANDS
  always_comb begin
    seq_nxt      = seq_r;
    seq_word_nxt = seq_word_r;
    ram_en       = 1'b0;
    ram_we       = 1'b0;
    ram_addr     = {seq_channel_r, seq_index_r};
    ram_wdata    = merge(ram_value, seq_wdata_r, seq_wstrb_r) & start_mask(seq_index_r);
    unique case (seq_r)
      CHAN_SEQ_IDLE: begin
        if (i_acc_valid && in_range && is_start) begin
          seq_nxt = CHAN_SEQ_START_READ;
        end else if (cmd_write && (chan_cmd_e'(cmd_op) == CMD_START)) begin
          seq_nxt      = CHAN_SEQ_CMD_READ;
          seq_word_nxt = '0;
        end
      end
      CHAN_SEQ_START_READ: begin
        ram_en  = 1'b1;
        seq_nxt = CHAN_SEQ_START_MERGE;
      end
      CHAN_SEQ_START_MERGE: begin
        ram_en  = seq_wstrb_r != '0;
        ram_we  = 1'b1;
        seq_nxt = CHAN_SEQ_IDLE;
      end
      CHAN_SEQ_CMD_READ: begin
        ram_en       = 1'b1;
        ram_addr     = {seq_channel_r, seq_word_r};
        seq_word_nxt = seq_word_r + 1'b1;
        if (seq_word_r == 3'(START_USED - 1)) begin
          seq_nxt = CHAN_SEQ_CMD_WAIT;
        end
      end
      CHAN_SEQ_CMD_WAIT: begin
        seq_nxt = CHAN_SEQ_CMD_ISSUE;
      end
      CHAN_SEQ_CMD_ISSUE: begin
        seq_nxt = CHAN_SEQ_IDLE;
      end
      default: seq_nxt = CHAN_SEQ_IDLE;
    endcase
  end

  // The RAM has a word for every address value, so a read never passes its end.
  mls_ram_1p #(
      .WORDS(START_SLOTS),
      .WIDTH(32)
  ) u_start_ram (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .o_rdata(ram_rdata)
  );

  // RESET VALUES
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      written_r   <= '0;
      ram_known_r <= 1'b0;
    end else if (ram_en) begin
      if (ram_we) begin
        written_r[ram_addr] <= 1'b1;
      end else begin
        ram_known_r <= written_view[ram_addr];
      end
    end
  end

  assign ram_value = ram_known_r ? ram_rdata : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_r      <= CHAN_SEQ_IDLE;
      seq_word_r <= '0;
      seq_cmd_r  <= 1'b0;
    end else begin
      seq_r      <= seq_nxt;
      seq_word_r <= seq_word_nxt;
      seq_cmd_r  <= (seq_r == CHAN_SEQ_CMD_READ);
    end
  end

  always_ff @(posedge i_clk) begin
    if (seq_r == CHAN_SEQ_IDLE && i_acc_valid) begin
      seq_channel_r <= acc_index;
      seq_index_r   <= i_acc_offset[4:2] - OFS_START_FIRST[4:2];
      seq_wdata_r   <= i_acc_wdata;
      seq_wstrb_r   <= i_acc_write ? i_acc_wstrb : 4'd0;
      cmd_stamp_r   <= i_time;
    end
    seq_rd_word_r <= seq_word_r;
    if (seq_cmd_r) begin
      cmd_words_r[seq_rd_word_r] <= ram_value;
    end
  end

  // CHIP MODULO 33
  // 32 is -1 modulo 33, so alternating sums of 5-bit digits reduce the chip without a divide.
  always_comb begin
    logic signed [7:0] sum;
    sum = 8'(cmd_words_r[START_CHIP][4:0]) - 8'(cmd_words_r[START_CHIP][9:5]) +
          8'(cmd_words_r[START_CHIP][13:10]);
    if (sum < 0) begin
      sum = sum + 8'sd33;
    end else if (sum >= 8'sd33) begin
      sum = sum - 8'sd33;
    end
    chip_mod33 = sum[5:0];
  end

  always_comb begin
    cmd_nxt                  = '0;
    cmd_nxt.channel          = CHAN_W'(seq_channel_r);
    cmd_nxt.op               = CMD_START;
    cmd_nxt.stamp            = cmd_stamp_r;
    cmd_nxt.phase.carr_rate  = cmd_words_r[START_CARR_RATE];
    cmd_nxt.phase.code_rate  = cmd_words_r[START_CODE_RATE];
    cmd_nxt.phase.chip       = cmd_words_r[START_CHIP][CHIP_W-1:0];
    cmd_nxt.phase.code_frac  = cmd_words_r[START_CODE_FRAC];
    cmd_nxt.phase.epoch      = cmd_words_r[START_EPOCH][EPOCH_W-1:0];
    cmd_nxt.phase.carr_frac  = cmd_words_r[START_CARR_FRAC];
    cmd_nxt.phase.chip_mod33 = chip_mod33;
    cmd_nxt.phase.cl_count   = cmd_words_r[START_CL][CL_COUNT_W-1:0];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_valid_r <= 1'b0;
      cmd_r       <= '0;
    end else begin
      cmd_valid_r <= 1'b0;
      if (seq_r == CHAN_SEQ_CMD_ISSUE) begin
        cmd_valid_r <= 1'b1;
        cmd_r       <= cmd_nxt;
      end else if (cmd_write && (chan_cmd_e'(cmd_op) == CMD_STOP)) begin
        cmd_valid_r   <= 1'b1;
        cmd_r         <= '0;
        cmd_r.channel <= i_acc_channel;
        cmd_r.op      <= CMD_STOP;
        cmd_r.stamp   <= i_time;
      end
    end
  end

  assign o_cmd_valid = cmd_valid_r;
  assign o_cmd       = cmd_r;

  // RESPONSE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r  <= 1'b0;
      error_r <= 1'b0;
      rdata_r <= '0;
    end else begin
      done_r  <= done_nxt || (seq_r == CHAN_SEQ_START_MERGE) || (seq_r == CHAN_SEQ_CMD_ISSUE);
      error_r <= error_nxt;
      rdata_r <= (seq_r == CHAN_SEQ_START_MERGE) ? ram_value : rdata_nxt;
    end
  end

  assign o_acc_done  = done_r;
  assign o_acc_error = error_r;
  assign o_acc_rdata = rdata_r;

  // BOUNDARY CAPTURE
  for (genvar lane = 0; lane < LANES; lane++) begin : g_bnd
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        bnd_valid_r[lane] <= 1'b0;
      end else begin
        bnd_valid_r[lane] <= i_boundary_valid[lane] && (32'(i_boundary_slot[lane]) < LANE_CHANNELS);
      end
    end

    always_ff @(posedge i_clk) begin
      bnd_channel_r[lane] <= INDEX_W'(lane * LANE_CHANNELS) + INDEX_W'(i_boundary_slot[lane]);
      bnd_sample_r[lane]  <= i_boundary_sample[lane];
    end
  end

  // APPLY DECISION
  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      apply[c] = frozen_r[c] && (i_chan_state[c] == ST_IDLE);
      prior_release[c] = i_prior_release && (32'(i_prior_channel) == c);
    end
    apply_boundary = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (bnd_valid_r[lane] && frozen_view[bnd_channel_r[lane]] &&
          (bnd_sample_r[lane] > stamp_view[bnd_channel_r[lane]])) begin
        apply[bnd_channel_r[lane]] = 1'b1;
        apply_boundary[bnd_channel_r[lane]] = 1'b1;
      end
    end
  end

  // SET STATE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frozen_r <= '0;
      for (int c = 0; c < CHANNELS; c++) begin
        applied_r[c] <= '0;
        stamp_r[c]   <= '0;
      end
    end else begin
      for (int c = 0; c < CHANNELS; c++) begin
        if (apply[c]) begin
          applied_r[c] <= shadow_view[c];
          frozen_r[c]  <= 1'b0;
        end
      end
      if (commit_write) begin
        frozen_r[acc_index] <= 1'b1;
        stamp_r[acc_index]  <= i_time;
      end
    end
  end

  // CODE CHANGES
  // The lane derives a pending start's code words and L2C generator states from the set, so it is
  // told, in the first cycle of a new set, whether the set changed the fields they come from.
  localparam int unsigned CODE_KEY_W = $bits(signal_e) + CHIP_W + 11 + 4 * 32 + 20;
  logic [CHANNELS-1:0] code_differs;

  for (genvar c = 0; c < CHANNELS; c++) begin : g_code_key
    logic [CODE_KEY_W-1:0] next_key;
    logic [CODE_KEY_W-1:0] last_key;

    assign next_key = {shadow_view[c].signal_type, shadow_view[c].code_len, shadow_view[c].sec_len,
                       shadow_view[c].cm_taps, shadow_view[c].cm_init, shadow_view[c].cl_taps,
                       shadow_view[c].cl_init, shadow_view[c].cl_len};
    assign last_key = {applied_r[c].signal_type, applied_r[c].code_len, applied_r[c].sec_len,
                       applied_r[c].cm_taps, applied_r[c].cm_init, applied_r[c].cl_taps,
                       applied_r[c].cl_init, applied_r[c].cl_len};
    assign code_differs[c] = next_key != last_key;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      code_change_r <= '0;
    end else begin
      code_change_r <= apply & code_differs;
    end
  end

  // SHADOW BANKS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int entry = 0; entry < BANK_CHANNELS; entry++) begin
        shadow_even_r[entry] <= '0;
        shadow_odd_r[entry]  <= '0;
      end
    end else if (shadow_write) begin
      if (acc_index[0]) begin
        shadow_odd_r[acc_index[INDEX_W-1:1]] <=
            shadow_put(shadow_view[acc_index], shadow_index, shadow_merged);
      end else begin
        shadow_even_r[acc_index[INDEX_W-1:1]] <=
            shadow_put(shadow_view[acc_index], shadow_index, shadow_merged);
      end
    end
  end

  // PRIOR SET STATE
  logic [SET_SAMPLE_W-1:0] boundary_mark[CHANNELS];

  for (genvar c = 0; c < CHANNELS; c++) begin : g_mark
    localparam int unsigned LANE = c / LANE_CHANNELS;
    assign boundary_mark[c] = bnd_sample_r[LANE][SET_SAMPLE_W-1:0];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prior_valid_r <= '0;
      for (int c = 0; c < CHANNELS; c++) begin
        prior_r[c]        <= '0;
        prior_sample_r[c] <= '0;
      end
    end else begin
      for (int c = 0; c < CHANNELS; c++) begin
        if (apply_boundary[c]) begin
          prior_r[c].signal_type <= applied_r[c].signal_type;
          prior_r[c].profile     <= applied_r[c].profile;
          prior_r[c].code_len    <= applied_r[c].code_len;
          prior_r[c].dump_chips  <= applied_r[c].dump_chips;
          prior_r[c].sec_len     <= applied_r[c].sec_len;
          prior_sample_r[c]      <= boundary_mark[c];
          prior_valid_r[c]       <= 1'b1;
        end else if (prior_release[c]) begin
          prior_valid_r[c] <= 1'b0;
        end
      end
    end
  end

  assign o_chan_cfg = applied_r;

  for (genvar c = 0; c < CHANNELS; c++) begin : g_code_change
    assign o_code_change[c] = code_change_r[c];
  end

  for (genvar c = 0; c < CHANNELS; c++) begin : g_prior
    assign o_prior_cfg[c]    = prior_r[c];
    assign o_prior_valid[c]  = prior_valid_r[c];
    assign o_prior_sample[c] = prior_sample_r[c];
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_apply_unfrozen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(|(apply & ~frozen_r)));
  a_commit_not_frozen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    commit_write |-> !(|(apply & frozen_r & (CHANNELS'(1) << acc_index))));
  // The dump of a boundary that replaced a set must have started its program before the
  // channel's next boundary replaces another.
  a_prior_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(|(apply_boundary & prior_valid_r & ~prior_release)));
  a_seq_idle_on_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_acc_valid |-> seq_r == CHAN_SEQ_IDLE);

  // A set due at a boundary must be in force two cycles after the lane's pulse, the cycle in which
  // the lane reads the slot's new dump length.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_boundary_check
    logic [INDEX_W-1:0] channel;

    assign channel = INDEX_W'(lane * LANE_CHANNELS) + INDEX_W'(i_boundary_slot[lane]);

    a_boundary_set_cycle :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_boundary_valid[lane] && (32'(i_boundary_slot[lane]) < LANE_CHANNELS) && frozen_view[channel]
      && (i_boundary_sample[lane] > stamp_view[channel])
      |=> (apply[$past(
        channel
    )] || !frozen_r[$past(
        channel
    )]));
  end
`endif

endmodule

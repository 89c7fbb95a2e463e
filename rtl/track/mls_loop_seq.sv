// Program sequencer of the loop engine: start priority, dump intake, discard rule and state RAMs.
module mls_loop_seq
  import mls_pkg::*;
  import mls_loop_pkg::*;
#(
    parameter int unsigned CHANNELS = 32
) (
    input logic                 i_clk,
    input logic                 i_rst_n,
    input stime_t               i_time,
    input logic   [FRAME_W-1:0] i_frame_cycle,

    // LANE DUMP FIFOS
    input  logic  i_dump_valid[LANES],
    output logic  o_dump_pop  [LANES],
    input  dump_t i_dump      [LANES],

    // OTHER PROGRAMS
    input  logic  i_cmd_valid,
    input  logic  i_report_valid,
    input  logic  i_error_free,
    input  logic  i_applied_any,
    input  logic  i_applied_run,
    input  chan_t i_applied_channel,
    input  logic  i_vload_valid,
    output logic  o_start_cmd,
    output logic  o_start_report,
    output logic  o_start_applied,
    output logic  o_start_vload,

    // DUMP PROGRAM
    input  chan_state_e                i_state,             // state of the dump's channel
    input  logic        [CHANNELS-1:0] i_posted,
    output logic                       o_busy,
    output logic        [  STEP_W-1:0] o_step,
    output dump_t                      o_dump,
    output logic        [        31:0] o_head_start,
    output logic        [        31:0] o_cycle,
    output logic                       o_first_step,
    output logic                       o_commit,
    output logic        [        31:0] o_integration_start,

    // CHANNEL WORDS
    output loop_word_t o_word,
    output sync_word_t o_sync_word,
    input  loop_word_t i_commit_word,
    input  loop_word_t i_skip_word,
    input  sync_word_t i_sync_commit_word,
    input  loop_word_t i_load_word
);

  localparam int unsigned WORD_W = $bits(loop_word_t);
  localparam int unsigned INDEX_W = (CHANNELS > 1) ? $clog2(CHANNELS) : 1;

  // SEQUENCER STATE
  logic               busy_r;
  logic  [STEP_W-1:0] step_r;
  dump_t              dump_r;
  logic  [      31:0] head_start_r;
  logic  [      31:0] cycle_r;

  assign o_busy       = busy_r;
  assign o_step       = step_r;
  assign o_dump       = dump_r;
  assign o_head_start = head_start_r;
  assign o_cycle      = cycle_r;

  // DUMP INTAKE
  logic        seq_free;
  logic        take_dump;
  logic        take_lane;
  logic        dump_ready;
  logic [31:0] head_start;

  mls_loop_intake #(
      .CHANNELS(CHANNELS)
  ) u_intake (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_time       (i_time),
      .i_frame_cycle(i_frame_cycle),
      .i_cycle      (cycle_r),
      .i_dump_valid (i_dump_valid),
      .i_dump       (i_dump),
      .o_dump_pop   (o_dump_pop),
      .i_take       (take_dump),
      .o_ready      (dump_ready),
      .o_lane       (take_lane),
      .o_head_start (head_start)
  );

  // START PRIORITY
  always_comb begin
    seq_free = !busy_r && !i_applied_run;
    o_start_cmd = seq_free && i_cmd_valid;
    o_start_report = seq_free && !i_cmd_valid && i_report_valid && i_error_free;
    o_start_applied = seq_free && !i_cmd_valid && !i_report_valid && i_applied_any;
    o_start_vload = seq_free && !i_cmd_valid && !i_report_valid && !i_applied_any && i_vload_valid;
    take_dump       = seq_free && !i_cmd_valid && !i_report_valid && !i_applied_any && !i_vload_valid
                   && dump_ready;
  end

  // CHANNEL STATE RAM
  logic                     ram_en;
  logic                     ram_we;
  logic       [INDEX_W-1:0] ram_addr;
  loop_word_t               ram_wdata;
  loop_word_t               word;
  sync_word_t               sync_wdata;
  sync_word_t               sync_word;

  mls_ram_1p #(
      .WORDS(CHANNELS),
      .WIDTH(WORD_W)
  ) u_state_ram (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .o_rdata(word)
  );

  mls_ram_1p #(
      .WORDS(CHANNELS),
      .WIDTH($bits(sync_word_t))
  ) u_sync_ram (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(sync_wdata),
      .o_rdata(sync_word)
  );

  assign o_word      = word;
  assign o_sync_word = sync_word;

  // DISCARD RULE
  logic discard;
  logic idle_drop;
  logic posted_drop;
  logic decide_step;
  logic skip_write;

  always_comb begin
    o_first_step = busy_r && (step_r == STEP_W'(0));
    decide_step = busy_r && (step_r == STEP_W'(S_DECIDE));
    o_commit = busy_r && (step_r == STEP_W'(S_COMMIT));
    o_integration_start = word.prev_sample[31:0] + 1'b1;
    idle_drop = (i_state == ST_IDLE) || (i_state == ST_ERROR);
    posted_drop       = i_posted[INDEX_W'(dump_r.channel)]
                     && ((i_state == ST_PULL_IN) || (i_state == ST_TRACK) || (i_state == ST_COAST));
    discard = idle_drop || posted_drop || (word.load_pending && (dump_r.sample < word.load_sample));
  end

  // RAM PORT
  always_comb begin
    skip_write = decide_step && discard && !idle_drop;
    ram_en     = i_rst_n && (o_first_step || i_applied_run || skip_write || o_commit);
    ram_we     = i_applied_run || skip_write || o_commit;
    ram_addr   = INDEX_W'(i_applied_run ? i_applied_channel : dump_r.channel);
    if (i_applied_run) begin
      ram_wdata  = i_load_word;
      sync_wdata = '0;
    end else if (skip_write) begin
      ram_wdata  = i_skip_word;
      sync_wdata = sync_word;
    end else begin
      ram_wdata  = i_commit_word;
      sync_wdata = i_sync_commit_word;
    end
  end

  // SEQUENCER
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r       <= 1'b0;
      step_r       <= '0;
      head_start_r <= '0;
    end else if (take_dump) begin
      busy_r       <= 1'b1;
      step_r       <= '0;
      head_start_r <= head_start;
    end else if (busy_r) begin
      if ((decide_step && discard) || o_commit) begin
        busy_r <= 1'b0;
      end else begin
        step_r <= step_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take_dump) begin
      dump_r <= i_dump[take_lane];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycle_r <= '0;
    end else begin
      cycle_r <= cycle_r + 1'b1;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  property p_dump_channel;
    @(posedge i_clk) disable iff (!i_rst_n) take_dump |-> (32'(i_dump[take_lane].channel) < CHANNELS);
  endproperty
  a_dump_channel :
  assert property (p_dump_channel);

  property p_program_bound;
    @(posedge i_clk) disable iff (!i_rst_n) busy_r |-> (32'(step_r) <= S_COMMIT);
  endproperty
  a_program_bound :
  assert property (p_program_bound);

  property p_no_cmd_while_busy;
    @(posedge i_clk) disable iff (!i_rst_n)
      (busy_r || i_applied_run) |-> !(o_start_cmd || o_start_report || o_start_vload || o_start_applied);
  endproperty
  a_no_cmd_while_busy :
  assert property (p_no_cmd_while_busy);
`endif

endmodule

// Persistent parity check and reload limit of the loop engine.
module mls_loop_parity
  import mls_pkg::*;
  import mls_loop_pkg::*;
#(
    parameter  int unsigned CHANNELS = 32,
    localparam int unsigned INDEX_W  = (CHANNELS > 1) ? $clog2(CHANNELS) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // RELOAD REPORTS
    input  logic               i_report,          // served successful report
    input  logic [INDEX_W-1:0] i_report_channel,
    input  logic [       31:0] i_report_sample,
    output logic               o_limit,           // the report finds RELOAD_LIMIT reloads

    // DUMP PROGRAM
    input  logic               i_read,       // first program step
    input  logic               i_commit,
    input  logic [INDEX_W-1:0] i_channel,
    input  logic [       31:0] i_start,      // integration start, low bits
    input  logic               i_parity,
    input  logic               i_reload,
    input  logic               i_epoch_end,
    output logic               o_fault,

    // DISARMING
    input logic               i_clear,
    input logic [INDEX_W-1:0] i_clear_channel
);

  localparam int unsigned LIMIT_W = $clog2(RELOAD_LIMIT + 1);

  // A report while the check is armed keeps the first report's sample, so a word that every
  // reload leaves bad still meets the check instead of restarting its margin.
  // The check compares the low 32 bits of the samples, which holds while a channel dumps at
  // least once every 2^31 samples.
  logic [CHANNELS-1:0]              armed_r;
  logic [        31:0]              reload_sample;
  logic                             reload_after;
  logic                             arm;

  // RELOAD COUNT
  logic [CHANNELS-1:0][LIMIT_W-1:0] count_r;
  logic [CHANNELS-1:0]              dirty_r;
  logic                             dirty_at_end;

  assign o_limit = (count_r[i_report_channel] == LIMIT_W'(RELOAD_LIMIT));
  assign arm     = i_report && !o_limit;

  mls_ram_1r1w #(
      .WORDS(CHANNELS),
      .WIDTH(32)
  ) u_reload_samples (
      .i_clk  (i_clk),
      .i_we   (i_rst_n && arm && !armed_r[i_report_channel]),
      .i_waddr(i_report_channel),
      .i_wdata(i_report_sample),
      .i_re   (i_rst_n && i_read),
      .i_raddr(i_channel),
      .o_rdata(reload_sample)
  );

  // PARITY CHECK
  always_comb begin
    reload_after = $signed(i_start - reload_sample) > $signed(32'(RELOAD_GUARD));
    o_fault      = armed_r[i_channel] && reload_after && i_parity;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      armed_r <= '0;
    end else if (arm) begin
      armed_r[i_report_channel] <= 1'b1;
    end else if (i_clear) begin
      armed_r[i_clear_channel] <= 1'b0;
    end else if (i_commit && reload_after) begin
      armed_r[i_channel] <= 1'b0;
    end
  end

  // COUNT AND DIRTY FLAG
  // A dump that ends an epoch takes its own flags into the dirty flag before the count is judged.
  assign dirty_at_end = dirty_r[i_channel] || i_parity || i_reload;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dirty_r <= '0;
      count_r <= '0;
    end else if (arm) begin
      count_r[i_report_channel] <= count_r[i_report_channel] + 1'b1;
      dirty_r[i_report_channel] <= 1'b1;
    end else if (i_clear) begin
      count_r[i_clear_channel] <= '0;
      dirty_r[i_clear_channel] <= 1'b0;
    end else if (i_commit && i_epoch_end) begin
      if (!dirty_at_end) begin
        count_r[i_channel] <= '0;
      end
      dirty_r[i_channel] <= 1'b0;
    end else if (i_commit && (i_parity || i_reload)) begin
      dirty_r[i_channel] <= 1'b1;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  property p_one_source;
    @(posedge i_clk) disable iff (!i_rst_n) !(i_report && i_commit);
  endproperty
  a_one_source :
  assert property (p_one_source);

  property p_limit_clears;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_report && o_limit |-> i_clear && (i_clear_channel == i_report_channel);
  endproperty
  a_limit_clears :
  assert property (p_limit_clears);

  for (genvar c = 0; c < CHANNELS; c++) begin : g_count_checks
    property p_count_bound;
      @(posedge i_clk) disable iff (!i_rst_n) count_r[c] <= LIMIT_W'(RELOAD_LIMIT);
    endproperty
    a_count_bound :
    assert property (p_count_bound);

    property p_count_from_report;
      @(posedge i_clk) disable iff (!i_rst_n) $changed(
          count_r[c]
      ) && (count_r[c] != '0) |-> $past(
          arm && (32'(i_report_channel) == c)
      );
    endproperty
    a_count_from_report :
    assert property (p_count_from_report);
  end
`endif

endmodule

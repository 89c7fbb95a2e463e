// Persistent parity check of the loop engine after a successful code reload.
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
    input logic               i_arm,
    input logic [INDEX_W-1:0] i_arm_channel,
    input logic [       31:0] i_arm_sample,

    // DUMP PROGRAM
    input  logic               i_read,     // first program step
    input  logic               i_commit,
    input  logic [INDEX_W-1:0] i_channel,
    input  logic [       31:0] i_start,    // integration start, low bits
    input  logic               i_parity,
    output logic               o_fault,

    // DISARMING
    input logic               i_clear,
    input logic [INDEX_W-1:0] i_clear_channel
);

  // A report while the check is armed keeps the first report's sample, so a word that every
  // reload leaves bad still meets the check instead of restarting its margin.
  // The check compares the low 32 bits of the samples, which holds while a channel dumps at
  // least once every 2^31 samples.
  logic [CHANNELS-1:0] armed_r;
  logic [        31:0] reload_sample;
  logic                reload_after;

  mls_ram_1r1w #(
      .WORDS(CHANNELS),
      .WIDTH(32)
  ) u_reload_samples (
      .i_clk  (i_clk),
      .i_we   (i_rst_n && i_arm && !armed_r[i_arm_channel]),
      .i_waddr(i_arm_channel),
      .i_wdata(i_arm_sample),
      .i_re   (i_rst_n && i_read),
      .i_raddr(i_channel),
      .o_rdata(reload_sample)
  );

  always_comb begin
    reload_after = $signed(i_start - reload_sample) > $signed(32'(RELOAD_GUARD));
    o_fault      = armed_r[i_channel] && reload_after && i_parity;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      armed_r <= '0;
    end else if (i_arm) begin
      armed_r[i_arm_channel] <= 1'b1;
    end else if (i_clear) begin
      armed_r[i_clear_channel] <= 1'b0;
    end else if (i_commit && reload_after) begin
      armed_r[i_channel] <= 1'b0;
    end
  end

`ifndef SYNTHESIS
  property p_one_source;
    @(posedge i_clk) disable iff (!i_rst_n) !(i_arm && i_commit);
  endproperty
  a_one_source :
  assert property (p_one_source);
`endif

endmodule

// Channel set of the dump in the program, as it stood during the dump's integration.
module mls_loop_set
  import mls_pkg::*;
  import mls_loop_pkg::*;
#(
    parameter int unsigned CHANNELS = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    // APPLIED SETS AND THE SETS THEY REPLACED
    input chan_cfg_t                        i_chan_cfg    [CHANNELS],
    input chan_cfg_t                        i_prior_cfg   [CHANNELS],
    input logic                             i_prior_valid [CHANNELS],
    input logic          [SET_SAMPLE_W-1:0] i_prior_sample[CHANNELS],
    input loop_profile_t                    i_profile     [PROFILES],

    // DUMP PROGRAM
    input  logic                             i_first,
    input  chan_t                            i_channel,
    input  logic          [SET_SAMPLE_W-1:0] i_sample,
    output signal_e                          o_first_signal,  // in the first step
    output chan_cfg_t                        o_cfg,           // from the second step on
    output loop_profile_t                    o_profile,       // from the second step on

    // RELEASE OF A PRIOR SET
    output logic  o_release,
    output chan_t o_release_channel
);

  localparam int unsigned INDEX_W = (CHANNELS > 1) ? $clog2(CHANNELS) : 1;

  // SET OF THE DUMP
  // A dump of a channel whose prior set is kept ended at or before the boundary that replaced
  // it, so it takes the prior set. The dump of that boundary releases it.
  logic      [INDEX_W-1:0] index;
  logic                    prior;
  logic                    boundary;
  chan_cfg_t               first_cfg;

  always_comb begin
    index = INDEX_W'(i_channel);
    prior = i_prior_valid[index];
    boundary = prior && (i_prior_sample[index] == i_sample);
    first_cfg = prior ? i_prior_cfg[index] : i_chan_cfg[index];
  end

  assign o_first_signal = first_cfg.signal_type;

  chan_cfg_t     cfg_r;
  loop_profile_t profile_r;

  always_ff @(posedge i_clk) begin
    if (i_first) begin
      cfg_r     <= first_cfg;
      profile_r <= i_profile[first_cfg.profile];
    end
  end

  assign o_cfg     = cfg_r;
  assign o_profile = profile_r;

  // RELEASE
  logic  release_r;
  chan_t release_channel_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      release_r         <= 1'b0;
      release_channel_r <= '0;
    end else begin
      release_r         <= i_first && boundary;
      release_channel_r <= i_channel;
    end
  end

  assign o_release         = release_r;
  assign o_release_channel = release_channel_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic signed [SET_SAMPLE_W-1:0] past_boundary;

  assign past_boundary = $signed(i_sample - i_prior_sample[index]);

  property p_channel_in_range;
    @(posedge i_clk) disable iff (!i_rst_n) i_first |-> (32'(i_channel) < CHANNELS);
  endproperty
  a_channel_in_range :
  assert property (p_channel_in_range);

  // A dump that takes a kept set ended at or before the boundary that replaced it.
  property p_prior_not_after_boundary;
    @(posedge i_clk) disable iff (!i_rst_n) (i_first && prior) |-> (past_boundary <= 0);
  endproperty
  a_prior_not_after_boundary :
  assert property (p_prior_not_after_boundary);
`endif

endmodule

// Pulse blanking of one band: pulse samples and a programmed tail after them are zeroed.
module mls_fe_blank
  import mls_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // SAMPLES
    input  logic         i_step,     // one sample per frame, in the last frame cycle
    input  logic         i_deliver,  // the sample below is taken at this step
    input  band_sample_t i_sample,
    output band_sample_t o_sample,

    // SETTINGS
    input logic                    i_enable,
    input logic [     LEVEL_W-1:0] i_level,
    input logic [BLANK_HOLD_W-1:0] i_hold,

    // STATUS
    output logic [31:0] o_count
);

  logic [BLANK_HOLD_W-1:0] tail_r;  // samples still to blank after the last pulse sample
  logic [            31:0] count_r;
  logic                    pulse;
  logic                    blank;

  function automatic logic [LEVEL_W-1:0] magnitude(input level_t level);
    return level[LEVEL_W-1] ? LEVEL_W'(-level) : LEVEL_W'(level);
  endfunction

  // DECISION
  assign pulse = i_enable && !i_sample.bad && ((magnitude(
      i_sample.i
  ) >= i_level) || (magnitude(
      i_sample.q
  ) >= i_level));
  assign blank = pulse || (i_enable && !i_sample.bad && (tail_r != '0));

  // A blanked sample stays good, so dwells and dumps that contain it are not marked bad.
  assign o_sample = blank ? '{i: '0, q: '0, bad: 1'b0} : i_sample;

  // TAIL AND COUNT
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tail_r  <= '0;
      count_r <= '0;
    end else if (i_step) begin
      if (!i_enable) begin
        tail_r <= '0;
      end else if (i_deliver && pulse) begin
        tail_r <= i_hold;
      end else if (tail_r != '0) begin
        tail_r <= tail_r - 1'b1;
      end
      if (i_deliver && blank) begin
        count_r <= count_r + 32'd1;
      end
    end
  end

  assign o_count = count_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  property p_blank_only_enabled;
    @(posedge i_clk) disable iff (!i_rst_n) blank |-> i_enable;
  endproperty
  a_blank_only_enabled :
  assert property (p_blank_only_enabled);

  property p_tail_bounded;
    @(posedge i_clk) disable iff (!i_rst_n) i_step && i_deliver && pulse |=> tail_r == $past(
        i_hold
    );
  endproperty
  a_tail_bounded :
  assert property (p_tail_bounded);
`endif

endmodule

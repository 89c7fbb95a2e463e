// Three-word window of one channel's pilot code around the centre cell of a group.
module mls_verify_cache
  import mls_pkg::*;
  import mls_verify_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_init,
    input  logic         [CHIP_W-1:0] i_centre_chip,
    input  logic         [      31:0] i_centre_frac,
    input  logic         [WORD_W-1:0] i_word_count,
    input  logic         [      31:0] i_code_rate,
    input  logic         [CHIP_W-1:0] i_code_len,
    input  logic                      i_active,
    input  logic                      i_advance,
    output group_cache_t              o_cache,
    output logic                      o_full,
    output logic                      o_inflight,
    output logic                      o_fetch_valid,
    output logic         [WORD_W-1:0] o_fetch_word,
    input  logic                      i_fetch_accept,
    input  logic                      i_fetch_rvalid,
    input  logic         [      31:0] i_fetch_pilot
);

  function automatic logic [WORD_W-1:0] word_after(input logic [WORD_W-1:0] word,
                                                   input logic [WORD_W-1:0] count);
    return (word == count - 1'b1) ? '0 : word + 1'b1;
  endfunction

  function automatic logic [WORD_W-1:0] word_before(input logic [WORD_W-1:0] word,
                                                    input logic [WORD_W-1:0] count);
    return (word == '0) ? count - 1'b1 : word - 1'b1;
  endfunction

  group_cache_t              cache_r;
  logic                      inflight_r;
  logic         [WORD_W-1:0] inflight_word_r;

  // FETCH ORDER
  logic                      need_fetch;
  logic         [WORD_W-1:0] need_word;

  always_comb begin
    need_fetch = 1'b0;
    need_word  = cache_r[0].word;
    for (int entry = CACHE_WORDS - 1; entry >= 0; entry--) begin
      if (!cache_r[entry].valid) begin
        need_fetch = 1'b1;
        need_word  = cache_r[entry].word;
      end
    end
  end

  assign o_fetch_valid = i_active && need_fetch && !inflight_r;
  assign o_fetch_word  = need_word;

  // CENTRE REFERENCE
  // The reference holds the centre cell's phase for the current frame, so the
  // window covers every cell from the tick on.
  logic [CHIP_W-1:0] ref_chip_r;
  logic [      31:0] ref_frac_r;
  logic [      32:0] ref_sum;
  logic [CHIP_W-1:0] ref_chip_next;
  logic              word_change;

  assign ref_sum = {1'b0, ref_frac_r} + {1'b0, i_code_rate};
  assign ref_chip_next = !ref_sum[32] ? ref_chip_r :
                         (ref_chip_r == i_code_len - 1'b1) ? '0 : ref_chip_r + 1'b1;
  assign word_change = (ref_chip_next[CHIP_W-1:5] != ref_chip_r[CHIP_W-1:5]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_chip_r <= '0;
      ref_frac_r <= '0;
    end else if (i_init) begin
      ref_chip_r <= i_centre_chip;
      ref_frac_r <= i_centre_frac;
    end else if (i_advance) begin
      ref_chip_r <= ref_chip_next;
      ref_frac_r <= ref_sum[31:0];
    end
  end

  // WINDOW
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inflight_r      <= 1'b0;
      inflight_word_r <= '0;
      cache_r         <= '0;
    end else begin
      if (o_fetch_valid && i_fetch_accept) begin
        inflight_r      <= 1'b1;
        inflight_word_r <= need_word;
      end else if (i_fetch_rvalid) begin
        inflight_r <= 1'b0;
      end

      if (i_init) begin
        cache_r[0] <= '{
            valid: 1'b0,
            word: word_before(WORD_W'(i_centre_chip >> 5), i_word_count),
            pilot: '0
        };
        cache_r[1] <= '{valid: 1'b0, word: WORD_W'(i_centre_chip >> 5), pilot: '0};
        cache_r[2] <= '{
            valid: 1'b0,
            word: word_after(WORD_W'(i_centre_chip >> 5), i_word_count),
            pilot: '0
        };
      end else begin
        if (i_fetch_rvalid) begin
          for (int entry = 0; entry < CACHE_WORDS; entry++) begin
            if (!cache_r[entry].valid && (cache_r[entry].word == inflight_word_r)) begin
              cache_r[entry].valid <= 1'b1;
              cache_r[entry].pilot <= i_fetch_pilot;
            end
          end
        end
        if (i_advance && word_change) begin
          cache_r[0] <= cache_r[1];
          cache_r[1] <= cache_r[2];
          cache_r[2] <= '{valid: 1'b0, word: word_after(cache_r[2].word, i_word_count), pilot: '0};
          if (i_fetch_rvalid && !cache_r[2].valid && (cache_r[2].word == inflight_word_r)) begin
            cache_r[1].valid <= 1'b1;
            cache_r[1].pilot <= i_fetch_pilot;
          end
        end
      end
    end
  end

  assign o_cache    = cache_r;
  assign o_full     = cache_r[0].valid && cache_r[1].valid && cache_r[2].valid;
  assign o_inflight = inflight_r;

`ifndef SYNTHESIS
  property p_fetch_returns_once;
    @(posedge i_clk) disable iff (!i_rst_n) i_fetch_rvalid |-> inflight_r;
  endproperty
  a_fetch_returns_once :
  assert property (p_fetch_returns_once);

  property p_window_full_on_shift;
    @(posedge i_clk) disable iff (!i_rst_n) i_advance && word_change |-> cache_r[1].valid;
  endproperty
  a_window_full_on_shift :
  assert property (p_window_full_on_shift);
`endif

endmodule

// Level histogram and saturation count of one band over windows of a programmed length.
module mls_fe_histogram
  import mls_pkg::*;
#(
    parameter int unsigned SAMPLE_WIDTH = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // SAMPLES
    input logic         i_step,       // one sample per frame, in the last frame cycle
    input stime_t       i_step_time,  // T of that sample
    input band_sample_t i_sample,

    // SETTINGS
    input logic [HIST_LEN_W-1:0] i_len,
    input logic                  i_restart,
    input logic                  i_release,
    input logic [HIST_SEL_W-1:0] i_sel,

    // HELD SET
    output logic   [HIST_LEN_W-1:0] o_data,
    output logic                    o_ready,
    output logic   [           7:0] o_missed,
    output stime_t                  o_start,
    output logic                    o_loaded
);

  localparam int unsigned LEVELS = 1 << SAMPLE_WIDTH;
  localparam int unsigned BINS = 2 * LEVELS + 1;
  localparam int unsigned Q_FIRST = 16;
  localparam int unsigned SAT_BIN = 32;
  localparam logic [LEVEL_W-1:0] LARGEST = LEVEL_W'(LEVELS - 1);

  typedef logic [HIST_LEN_W-1:0] count_t;

  // COUNTING SET
  count_t                    count_r           [BINS];
  count_t                    count_nxt         [BINS];
  count_t                    position_r;
  stime_t                    start_r;
  logic                      restart_pending_r;

  // HELD SET
  count_t                    held_r            [BINS];
  stime_t                    held_start_r;
  logic                      ready_r;
  logic   [             7:0] missed_r;
  logic                      loaded_r;

  // SAMPLE DECODE
  logic                      active;
  logic                      first;
  logic                      last;
  count_t                    position;
  logic   [SAMPLE_WIDTH-1:0] bin_i;
  logic   [SAMPLE_WIDTH-1:0] bin_q;
  logic                      saturated;
  logic                      hold_free;

  function automatic logic [LEVEL_W-1:0] magnitude(input level_t level);
    return level[LEVEL_W-1] ? LEVEL_W'(-level) : LEVEL_W'(level);
  endfunction

  // WINDOW POSITION
  assign active    = (i_len != '0);
  assign first     = restart_pending_r || i_restart || (position_r == '0);
  assign position  = first ? '0 : position_r;
  assign last      = (position == i_len - 1'b1);
  assign hold_free = !ready_r || i_release;

  // BINS
  // Level 2k - (LEVELS - 1) counts in bin k. Levels are odd, so dropping bit 0 and adding
  // LEVELS / 2 modulo LEVELS gives k.
  assign bin_i     = i_sample.i[SAMPLE_WIDTH:1] + SAMPLE_WIDTH'(LEVELS / 2);
  assign bin_q     = i_sample.q[SAMPLE_WIDTH:1] + SAMPLE_WIDTH'(LEVELS / 2);
  assign saturated = (magnitude(i_sample.i) == LARGEST) || (magnitude(i_sample.q) == LARGEST);

  always_comb begin
    for (int bin = 0; bin < BINS; bin++) begin
      count_nxt[bin] = first ? '0 : count_r[bin];
    end
    if (!i_sample.bad) begin
      for (int level = 0; level < LEVELS; level++) begin
        if (bin_i == SAMPLE_WIDTH'(level)) begin
          count_nxt[level] = count_nxt[level] + 1'b1;
        end
        if (bin_q == SAMPLE_WIDTH'(level)) begin
          count_nxt[LEVELS+level] = count_nxt[LEVELS+level] + 1'b1;
        end
      end
      if (saturated) begin
        count_nxt[2*LEVELS] = count_nxt[2*LEVELS] + 1'b1;
      end
    end
  end

  // COUNTING
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int bin = 0; bin < BINS; bin++) begin
        count_r[bin] <= '0;
      end
      position_r        <= '0;
      start_r           <= '0;
      restart_pending_r <= 1'b0;
    end else begin
      if (i_step) begin
        restart_pending_r <= 1'b0;
      end else if (i_restart) begin
        restart_pending_r <= 1'b1;
      end

      if (i_step && active) begin
        for (int bin = 0; bin < BINS; bin++) begin
          count_r[bin] <= count_nxt[bin];
        end
        if (first) begin
          start_r <= i_step_time;
        end
        position_r <= last ? '0 : position + 1'b1;
      end else if (i_step) begin
        position_r <= '0;
      end
    end
  end

  // HAND-OVER TO THE HELD SET
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int bin = 0; bin < BINS; bin++) begin
        held_r[bin] <= '0;
      end
      held_start_r <= '0;
      ready_r      <= 1'b0;
      missed_r     <= '0;
      loaded_r     <= 1'b0;
    end else begin
      logic [7:0] missed;
      missed = i_restart ? '0 : missed_r;
      loaded_r <= 1'b0;
      if (i_release) begin
        ready_r <= 1'b0;
      end

      if (i_step && active && last) begin
        if (hold_free) begin
          for (int bin = 0; bin < BINS; bin++) begin
            held_r[bin] <= count_nxt[bin];
          end
          held_start_r <= first ? i_step_time : start_r;
          ready_r      <= 1'b1;
          loaded_r     <= 1'b1;
        end else begin
          missed = missed + 1'b1;
        end
      end
      missed_r <= missed;
    end
  end

  // READOUT
  always_comb begin
    o_data = '0;
    for (int level = 0; level < LEVELS; level++) begin
      if (i_sel == HIST_SEL_W'(level)) begin
        o_data = held_r[level];
      end
      if (i_sel == HIST_SEL_W'(Q_FIRST + level)) begin
        o_data = held_r[LEVELS+level];
      end
    end
    if (i_sel == HIST_SEL_W'(SAT_BIN)) begin
      o_data = held_r[2*LEVELS];
    end
  end

  assign o_ready  = ready_r;
  assign o_missed = missed_r;
  assign o_start  = held_start_r;
  assign o_loaded = loaded_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  property p_position_in_window;
    @(posedge i_clk) disable iff (!i_rst_n) active && !first |-> (position_r < i_len);
  endproperty
  a_position_in_window :
  assert property (p_position_in_window);

  property p_load_sets_ready;
    @(posedge i_clk) disable iff (!i_rst_n) o_loaded |-> o_ready;
  endproperty
  a_load_sets_ready :
  assert property (p_load_sets_ready);

  property p_bad_is_zero;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_step && i_sample.bad |-> (i_sample.i == '0) && (i_sample.q == '0);
  endproperty
  a_bad_is_zero :
  assert property (p_bad_is_zero);
`endif

endmodule

// Front-end sample port with sample-domain capture, CDC FIFO and core-side conditioning.
module mls_fe_port
  import mls_pkg::*;
#(
    parameter int unsigned SAMPLE_WIDTH = 4,
    localparam int unsigned ENTRY_W = 2 * SAMPLE_WIDTH + 1,
    localparam int unsigned FILL_W = $clog2(FIFO_DEPTH) + 1
) (
    // SAMPLE DOMAIN
    input logic                    i_fe_clk,
    input logic                    i_fe_rst_n,
    input logic                    i_valid,
    input logic [SAMPLE_WIDTH-1:0] i_i,
    input logic [SAMPLE_WIDTH-1:0] i_q,

    // CORE DOMAIN
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_enable,
    input  logic                      i_format,
    input  logic                      i_pop,
    input  logic                      i_frame_last,
    input  stime_t                    i_time,
    input  fe_cfg_t                   i_cfg,
    output band_sample_t              o_sample,
    output logic         [FILL_W-1:0] o_fill,
    output logic                      o_overflow,
    output logic                      o_down,
    output logic         [      31:0] o_sample_count,
    output logic         [      31:0] o_sat_count,
    output logic         [      31:0] o_gap_count,

    // HISTOGRAM AND BLANKING
    output logic   [HIST_LEN_W-1:0] o_hist_data,
    output logic                    o_hist_ready,
    output logic   [           7:0] o_hist_missed,
    output stime_t                  o_hist_start,
    output logic                    o_hist_loaded,
    output logic   [          31:0] o_blanked_count
);

  typedef struct packed {
    logic                    bad;
    logic [SAMPLE_WIDTH-1:0] i;
    logic [SAMPLE_WIDTH-1:0] q;
  } entry_t;

  // SAMPLE DOMAIN STATE
  logic                enable_fe;
  logic                write_r;
  entry_t              wr_entry;
  logic                wr_full;
  logic                wr_up;
  logic                push;
  logic                overflow;
  logic                ovf_toggle_r;

  // CORE DOMAIN STATE
  entry_t              rd_entry;
  logic                rd_up;
  logic                up_seen_r;
  logic                ovf_toggle_sync;
  logic                ovf_toggle_d_r;
  logic                ovf_seen_r;
  logic                inphase_saturated;
  logic                quadrature_saturated;
  logic         [31:0] sample_count_r;
  logic         [31:0] sat_count_r;
  logic         [31:0] gap_count_r;

  // CONDITIONING
  band_sample_t        mapped;
  band_sample_t        raw;
  logic                deliver;
  stime_t              time_next_r;

  // SAMPLE DOMAIN
  mls_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_enable_sync (
      .i_clk  (i_fe_clk),
      .i_rst_n(i_fe_rst_n),
      .i_d    (i_enable),
      .o_q    (enable_fe)
  );

  always_ff @(posedge i_fe_clk) begin
    if (!i_fe_rst_n) begin
      write_r <= 1'b0;
    end else begin
      write_r <= enable_fe;
    end
  end

  // The pins go straight into the FIFO row, with no capture register ahead of
  // it. A register there would hold the last sample before a stopped clock
  // until the clock came back, and the band would underflow one tick early.
  assign wr_entry.bad = !i_valid;
  assign wr_entry.i   = i_valid ? i_i : '0;
  assign wr_entry.q   = i_valid ? i_q : '0;
  assign push         = write_r && wr_up && !wr_full;
  assign overflow     = write_r && wr_up && wr_full;

  always_ff @(posedge i_fe_clk) begin
    if (!i_fe_rst_n) begin
      ovf_toggle_r <= 1'b0;
    end else if (!wr_up) begin
      ovf_toggle_r <= 1'b0;
    end else if (overflow) begin
      ovf_toggle_r <= !ovf_toggle_r;
    end
  end

  // FIFO
  mls_cdc_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .i_wr_clk  (i_fe_clk),
      .i_wr_rst_n(i_fe_rst_n),
      .i_wr_valid(push),
      .i_wr_data (wr_entry),
      .o_wr_full (wr_full),
      .o_wr_up   (wr_up),
      .i_rd_clk  (i_clk),
      .i_rd_rst_n(i_rst_n),
      .i_rd_pop  (i_pop),
      .o_rd_data (rd_entry),
      .o_rd_fill (o_fill),
      .o_rd_up   (rd_up)
  );

  // OVERFLOW INTO THE CORE
  mls_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_ovf_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (ovf_toggle_r),
      .o_q    (ovf_toggle_sync)
  );

  // The toggle takes one flop more than the up flag. A sample-domain reset
  // clears both on one edge, and the extra flop makes the core see the band
  // down no later than the toggle change, so no false overflow is reported.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ovf_toggle_d_r <= 1'b0;
      ovf_seen_r     <= 1'b0;
    end else begin
      ovf_toggle_d_r <= ovf_toggle_sync;
      ovf_seen_r     <= ovf_toggle_d_r;
    end
  end

  // BAND DOWN
  // The write side is not up during the handshake that follows a core reset,
  // and that is not a fault. The band counts as down only once it has been up
  // since the core reset, and only while it is enabled, so resetting the
  // sample domain of a disabled band raises no fault.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      up_seen_r <= 1'b0;
    end else if (rd_up) begin
      up_seen_r <= 1'b1;
    end
  end

  assign o_overflow = rd_up && (ovf_toggle_d_r != ovf_seen_r);
  assign o_down     = up_seen_r && !rd_up && i_enable;

  // LEVEL MAPPING
  function automatic level_t map_level(input logic [SAMPLE_WIDTH-1:0] code, input logic format);
    logic   [  SAMPLE_WIDTH:0] odd_code;
    logic   [SAMPLE_WIDTH-1:0] magnitude;
    level_t                    level;
    odd_code  = {code, 1'b1};
    magnitude = {code[SAMPLE_WIDTH-2:0], 1'b1};
    if (!format) begin
      odd_code[SAMPLE_WIDTH] = !odd_code[SAMPLE_WIDTH];
      level = level_t'($signed(odd_code));
    end else if (code[SAMPLE_WIDTH-1]) begin
      level = -level_t'(magnitude);
    end else begin
      level = level_t'(magnitude);
    end
    return level;
  endfunction

  function automatic logic is_largest(input logic [SAMPLE_WIDTH-1:0] code, input logic format);
    logic largest;
    if (!format) begin
      largest = (code == '0) || (code == '1);
    end else begin
      largest = (code[SAMPLE_WIDTH-2:0] == '1);
    end
    return largest;
  endfunction

  assign mapped.i = rd_entry.bad ? '0 : map_level(rd_entry.i, i_format);
  assign mapped.q = rd_entry.bad ? '0 : map_level(rd_entry.q, i_format);
  assign mapped.bad = rd_entry.bad;
  assign inphase_saturated = is_largest(rd_entry.i, i_format);
  assign quadrature_saturated = is_largest(rd_entry.q, i_format);

  // COUNTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sample_count_r <= '0;
      sat_count_r    <= '0;
      gap_count_r    <= '0;
    end else if (i_pop) begin
      if (rd_entry.bad) begin
        gap_count_r <= gap_count_r + 32'd1;
      end else begin
        sample_count_r <= sample_count_r + 32'd1;
        if (inphase_saturated || quadrature_saturated) begin
          sat_count_r <= sat_count_r + 32'd1;
        end
      end
    end
  end

  assign o_sample_count = sample_count_r;
  assign o_sat_count    = sat_count_r;
  assign o_gap_count    = gap_count_r;

  // DELIVERED SAMPLE
  // The time base pops in the last frame cycle only to deliver, so a pop there by an enabled band
  // that is not down is the sample of the next T. Any other frame delivers a bad sample.
  assign deliver        = i_frame_last && i_pop && i_enable && !o_down;
  assign raw            = deliver ? mapped : '{i: '0, q: '0, bad: 1'b1};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      time_next_r <= stime_t'(1);
    end else begin
      time_next_r <= i_time + stime_t'(1);
    end
  end

  // HISTOGRAM ON RAW SAMPLES
  mls_fe_histogram #(
      .SAMPLE_WIDTH(SAMPLE_WIDTH)
  ) u_histogram (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_step     (i_frame_last),
      .i_step_time(time_next_r),
      .i_sample   (raw),
      .i_len      (i_cfg.hist_len),
      .i_restart  (i_cfg.hist_restart),
      .i_release  (i_cfg.hist_release),
      .i_sel      (i_cfg.hist_sel),
      .o_data     (o_hist_data),
      .o_ready    (o_hist_ready),
      .o_missed   (o_hist_missed),
      .o_start    (o_hist_start),
      .o_loaded   (o_hist_loaded)
  );

  // BLANKING
  mls_fe_blank u_blank (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_step   (i_frame_last),
      .i_deliver(deliver),
      .i_sample (mapped),
      .o_sample (o_sample),
      .i_enable (i_cfg.blank_enable),
      .i_level  (i_cfg.blank_level),
      .i_hold   (i_cfg.blank_hold),
      .o_count  (o_blanked_count)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (SAMPLE_WIDTH == 2 || SAMPLE_WIDTH == 4)
    else $fatal(1, "SAMPLE_WIDTH must be 2 or 4");
  end

  property p_pop_not_empty;
    @(posedge i_clk) disable iff (!i_rst_n) i_pop |-> (o_fill != '0);
  endproperty
  a_pop_not_empty :
  assert property (p_pop_not_empty);

  property p_overflow_only_up;
    @(posedge i_clk) disable iff (!i_rst_n) o_overflow |-> !o_down;
  endproperty
  a_overflow_only_up :
  assert property (p_overflow_only_up);

  property p_down_only_from_up;
    @(posedge i_clk) disable iff (!i_rst_n) o_down |-> up_seen_r && i_enable;
  endproperty
  a_down_only_from_up :
  assert property (p_down_only_from_up);

  property p_bad_is_zero;
    @(posedge i_clk) disable iff (!i_rst_n)
      (o_fill != '0) && o_sample.bad |-> (rd_entry.i == '0) && (rd_entry.q == '0);
  endproperty
  a_bad_is_zero :
  assert property (p_bad_is_zero);
`endif

endmodule

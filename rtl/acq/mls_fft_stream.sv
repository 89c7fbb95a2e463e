// Pass sideband delay, butterfly write-back and the registered stream to peak search.
module mls_fft_stream #(
    parameter  int unsigned FFT_POINTS = 65536,
    parameter  int unsigned LATENCY    = 9,                   // address issue to butterfly output
    localparam int unsigned LOG2N      = $clog2(FFT_POINTS),
    localparam int unsigned RADIX      = 4,
    localparam int unsigned WORD_W     = 16
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic                                i_flush,
    input  logic                                i_aborted,       // one cycle of an aborted job end
    // PASS
    input  logic                                i_stream,
    input  logic                                i_first_bin,
    input  logic                                i_last_bin,
    input  logic signed [      7:0]             i_bin,
    input  logic        [      7:0]             i_exponent,
    input  logic                                i_valid,
    input  logic                                i_first,
    input  logic                                i_last,
    input  logic        [RADIX-1:0][ LOG2N-1:0] i_point,
    input  logic        [RADIX-1:0][WORD_W-1:0] i_data,          // LATENCY cycles after i_valid
    // WRITE-BACK
    output logic                                o_valid,         // butterfly output present
    output logic                                o_write,
    output logic        [RADIX-1:0][ LOG2N-1:0] o_write_point,
    output logic                                o_bin_end,
    output logic                                o_job_end,
    // PEAK SEARCH
    output logic                                o_pk_valid,
    output logic                                o_pk_job_start,
    output logic                                o_pk_bin_start,
    output logic                                o_pk_bin_end,
    output logic                                o_pk_job_end,
    output logic                                o_pk_aborted,
    output logic signed [      7:0]             o_pk_bin,
    output logic        [      7:0]             o_pk_exponent,
    output logic        [RADIX-1:0][WORD_W-1:0] o_pk_data,
    output logic        [RADIX-1:0][ LOG2N-1:0] o_pk_tau
);

  localparam bit ODD = (LOG2N % 2) == 1;
  localparam int unsigned DIGITS = LOG2N / 2;

  // Output position to lag, by digit reversal.
  function automatic logic [LOG2N-1:0] lag_of(input logic [LOG2N-1:0] position);
    logic [LOG2N-1:0] lag;
    lag = '0;
    if (ODD) begin
      lag[0] = position[LOG2N-1];
      for (int d = 0; d < DIGITS; d++) begin
        lag[1+2*d+:2] = position[2*(DIGITS-1-d)+:2];
      end
    end else begin
      for (int d = 0; d < DIGITS; d++) begin
        lag[2*d+:2] = position[2*(DIGITS-1-d)+:2];
      end
    end
    return lag;
  endfunction

  // SIDEBAND
  logic [LATENCY-1:0]                       valid_d;
  logic [LATENCY-1:0]                       first_d;
  logic [LATENCY-1:0]                       last_d;
  logic [LATENCY-1:0][RADIX-1:0][LOG2N-1:0] point_d;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_d <= '0;
    end else if (i_flush) begin
      valid_d <= '0;
    end else begin
      valid_d <= {valid_d[LATENCY-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    first_d <= {first_d[LATENCY-2:0], i_first};
    last_d  <= {last_d[LATENCY-2:0], i_last};
    point_d <= {point_d[LATENCY-2:0], i_point};
  end

  assign o_valid       = valid_d[LATENCY-1];
  assign o_write       = valid_d[LATENCY-1] && !i_stream;
  assign o_write_point = point_d[LATENCY-1];

  // STREAM FLAGS
  logic stream_valid;
  logic stream_bin_start;
  logic stream_bin_end;
  logic stream_job_start;
  logic stream_job_end;

  assign stream_valid     = valid_d[LATENCY-1] && i_stream;
  assign stream_bin_start = stream_valid && first_d[LATENCY-1];
  assign stream_bin_end   = stream_valid && last_d[LATENCY-1];
  assign stream_job_start = stream_bin_start && i_first_bin;
  assign stream_job_end   = stream_bin_end && i_last_bin;
  assign o_bin_end        = stream_bin_end;
  assign o_job_end        = stream_job_end;

  // OUTPUT REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_pk_valid     <= 1'b0;
      o_pk_job_start <= 1'b0;
      o_pk_bin_start <= 1'b0;
      o_pk_bin_end   <= 1'b0;
      o_pk_job_end   <= 1'b0;
      o_pk_aborted   <= 1'b0;
    end else begin
      o_pk_valid     <= stream_valid && !i_flush;
      o_pk_job_start <= stream_job_start && !i_flush;
      o_pk_bin_start <= stream_bin_start && !i_flush;
      o_pk_bin_end   <= stream_bin_end && !i_flush;
      o_pk_job_end   <= (stream_job_end && !i_flush) || i_aborted;
      o_pk_aborted   <= i_aborted;
    end
  end

  always_ff @(posedge i_clk) begin
    if (stream_valid) begin
      o_pk_data     <= i_data;
      o_pk_bin      <= i_bin;
      o_pk_exponent <= i_exponent;
      for (int lane = 0; lane < RADIX; lane++) begin
        o_pk_tau[lane] <= lag_of(point_d[LATENCY-1][lane]);
      end
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  property p_aborted_alone;
    @(posedge i_clk) disable iff (!i_rst_n) o_pk_aborted |-> o_pk_job_end && !o_pk_valid;
  endproperty
  a_aborted_alone :
  assert property (p_aborted_alone);

  property p_flags_with_valid;
    @(posedge i_clk) disable iff (!i_rst_n)
      (o_pk_job_start || o_pk_bin_start || o_pk_bin_end) |-> o_pk_valid;
  endproperty
  a_flags_with_valid :
  assert property (p_flags_with_valid);

  property p_job_end_closes_bin;
    @(posedge i_clk) disable iff (!i_rst_n) o_pk_job_end && !o_pk_aborted |-> o_pk_bin_end;
  endproperty
  a_job_end_closes_bin :
  assert property (p_job_end_closes_bin);
`endif

endmodule

// One FFT buffer of four one-port banks with lane routing and a running maximum.
module mls_fft_buffer
  import mls_acq_pkg::*;
#(
    parameter  int unsigned FFT_POINTS = 65536,
    localparam int unsigned LOG2N      = $clog2(FFT_POINTS),
    localparam int unsigned BANKS      = 4,
    localparam int unsigned WORD_W     = 16,
    localparam int unsigned ENERGY_W   = LOG2N + 16
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    // BUTTERFLY READS, DATA TWO CYCLES LATER
    input  logic                            i_rd_valid,
    input  logic [   BANKS-1:0][ LOG2N-1:0] i_rd_point,
    output logic [   BANKS-1:0][WORD_W-1:0] o_rd_data,
    // BUTTERFLY WRITES
    input  logic                            i_wr_valid,
    input  logic [   BANKS-1:0][ LOG2N-1:0] i_wr_point,
    input  logic [   BANKS-1:0][WORD_W-1:0] i_wr_data,
    // CAPTURE OR REPLICA LOAD
    input  logic                            i_ld_valid,
    input  logic [   LOG2N-1:0]             i_ld_point,
    input  logic [  WORD_W-1:0]             i_ld_data,
    // LARGEST |I| + |Q| AND SUM OF I^2 + Q^2 WRITTEN SINCE THE CLEAR
    input  logic                            i_max_clear,
    output logic [         8:0]             o_max,
    output logic [ENERGY_W-1:0]             o_energy
);

  localparam int unsigned BANK_WORDS = FFT_POINTS / BANKS;
  localparam int unsigned BANK_ADDR_W = LOG2N - 2;
  localparam int unsigned DIGITS = (LOG2N + 1) / 2;
  localparam int unsigned SOURCES = 2 * BANKS + 1;  // writes, reads, load
  localparam int unsigned HALF_W = WORD_W / 2;

  // Bank of a point, the sum of its base-4 digits modulo 4
  function automatic fft_bank_t bank_of(input logic [LOG2N-1:0] point);
    logic      [2*DIGITS-1:0] padded;
    fft_bank_t                sum;
    padded = (2 * DIGITS)'(point);
    sum    = '0;
    for (int d = 0; d < DIGITS; d++) begin
      sum = sum + padded[2*d+:2];
    end
    return sum;
  endfunction

  function automatic logic [7:0] magnitude(input logic [HALF_W-1:0] value);
    logic signed [8:0] wide;
    wide = 9'(signed'(value));
    return (wide < 0) ? 8'(-wide) : 8'(wide);
  endfunction

  function automatic logic [15:0] power(input logic [WORD_W-1:0] word);
    logic signed [HALF_W-1:0] re;
    logic signed [HALF_W-1:0] im;
    re = word[WORD_W-1:HALF_W];
    im = word[HALF_W-1:0];
    return 16'(re * re) + 16'(im * im);
  endfunction

  function automatic logic [8:0] larger(input logic [8:0] first, input logic [8:0] second);
    return (first > second) ? first : second;
  endfunction

  // LANE BANKS
  fft_bank_t [BANKS-1:0] rd_bank;
  fft_bank_t [BANKS-1:0] wr_bank;
  fft_bank_t             ld_bank;

  always_comb begin
    for (int lane = 0; lane < BANKS; lane++) begin
      rd_bank[lane] = bank_of(i_rd_point[lane]);
      wr_bank[lane] = bank_of(i_wr_point[lane]);
    end
  end

  assign ld_bank = bank_of(i_ld_point);

  // BANK REQUESTS
  logic [BANKS-1:0]                  bank_en;
  logic [BANKS-1:0]                  bank_we;
  logic [BANKS-1:0][BANK_ADDR_W-1:0] bank_addr;
  logic [BANKS-1:0][     WORD_W-1:0] bank_wdata;
  logic [BANKS-1:0][     WORD_W-1:0] bank_rdata;
  logic [BANKS-1:0][    SOURCES-1:0] bank_hits;

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      bank_en[bank]    = 1'b0;
      bank_we[bank]    = 1'b0;
      bank_addr[bank]  = '0;
      bank_wdata[bank] = '0;
      bank_hits[bank]  = '0;
      if (i_ld_valid && (ld_bank == fft_bank_t'(bank))) begin
        bank_en[bank]              = 1'b1;
        bank_we[bank]              = 1'b1;
        bank_addr[bank]            = i_ld_point[LOG2N-1:2];
        bank_wdata[bank]           = i_ld_data;
        bank_hits[bank][SOURCES-1] = 1'b1;
      end
      for (int lane = 0; lane < BANKS; lane++) begin
        if (i_wr_valid && (wr_bank[lane] == fft_bank_t'(bank))) begin
          bank_en[bank]         = 1'b1;
          bank_we[bank]         = 1'b1;
          bank_addr[bank]       = i_wr_point[lane][LOG2N-1:2];
          bank_wdata[bank]      = i_wr_data[lane];
          bank_hits[bank][lane] = 1'b1;
        end
        if (i_rd_valid && (rd_bank[lane] == fft_bank_t'(bank))) begin
          bank_en[bank]               = 1'b1;
          bank_we[bank]               = 1'b0;
          bank_addr[bank]             = i_rd_point[lane][LOG2N-1:2];
          bank_hits[bank][BANKS+lane] = 1'b1;
        end
      end
    end
  end

  // BANKS
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    mls_ram_1p #(
        .WORDS(BANK_WORDS),
        .WIDTH(WORD_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (bank_en[bank]),
        .i_we   (bank_we[bank]),
        .i_addr (bank_addr[bank]),
        .i_wdata(bank_wdata[bank]),
        .o_rdata(bank_rdata[bank])
    );
  end

  // READ RETURN
  fft_bank_t [BANKS-1:0] rd_bank_r;

  always_ff @(posedge i_clk) begin
    rd_bank_r <= rd_bank;
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < BANKS; lane++) begin
      o_rd_data[lane] <= bank_rdata[rd_bank_r[lane]];
    end
  end

  // RUNNING MAXIMUM
  // Loads and butterfly writes never share a buffer, so one cycle has at most four words.
  logic [BANKS-1:0][WORD_W-1:0] written;
  logic [BANKS-1:0]             written_valid;
  logic [BANKS-1:0][       8:0] lane_max_r;
  logic [      8:0]             pair_max      [2];
  logic [      8:0]             cycle_max;
  logic                         clear_r;
  logic [      8:0]             max_r;
  logic [      8:0]             max_nxt;

  always_comb begin
    for (int lane = 0; lane < BANKS; lane++) begin
      written[lane]       = i_wr_data[lane];
      written_valid[lane] = i_wr_valid;
    end
    if (i_ld_valid) begin
      written[0]       = i_ld_data;
      written_valid[0] = 1'b1;
    end
  end

  // LANE MAGNITUDES AND POWERS
  logic [BANKS-1:0][15:0] lane_power_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lane_max_r   <= '0;
      lane_power_r <= '0;
    end else begin
      for (int lane = 0; lane < BANKS; lane++) begin
        lane_max_r[lane]   <= '0;
        lane_power_r[lane] <= '0;
        if (written_valid[lane]) begin
          lane_max_r[lane] <= 9'(magnitude(
              written[lane][WORD_W-1:HALF_W]
          )) + 9'(magnitude(
              written[lane][HALF_W-1:0]
          ));
          lane_power_r[lane] <= power(written[lane]);
        end
      end
    end
  end

  // MAXIMUM TREE AND UPDATE
  assign pair_max[0] = larger(lane_max_r[0], lane_max_r[1]);
  assign pair_max[1] = larger(lane_max_r[2], lane_max_r[3]);
  assign cycle_max   = larger(pair_max[0], pair_max[1]);

  // The clear waits one cycle with the magnitudes, so words written in its own cycle still count.
  always_comb begin
    max_nxt = clear_r ? '0 : max_r;
    max_nxt = larger(max_nxt, cycle_max);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_r <= '0;
      max_r   <= '0;
    end else begin
      clear_r <= i_max_clear;
      max_r   <= max_nxt;
    end
  end

  assign o_max = max_r;

  // ENERGY
  logic [        17:0] cycle_power;
  logic [ENERGY_W-1:0] energy_r;

  assign cycle_power = 18'(lane_power_r[0]) + 18'(lane_power_r[1]) + 18'(lane_power_r[2]) +
                       18'(lane_power_r[3]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      energy_r <= '0;
    end else begin
      energy_r <= (clear_r ? '0 : energy_r) + ENERGY_W'(cycle_power);
    end
  end

  assign o_energy = energy_r;

`ifndef SYNTHESIS
  // ASSERTIONS
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_check
    property p_one_access;
      @(posedge i_clk) disable iff (!i_rst_n) $onehot0(
          bank_hits[bank]
      );
    endproperty
    a_one_access :
    assert property (p_one_access)
    else $error("bank conflict in bank %0d: sources %b", bank, bank_hits[bank]);
  end

  property p_load_alone;
    @(posedge i_clk) disable iff (!i_rst_n) i_ld_valid |-> !i_wr_valid && !i_rd_valid;
  endproperty
  a_load_alone :
  assert property (p_load_alone);

  property p_no_read_and_write;
    @(posedge i_clk) disable iff (!i_rst_n) !(i_rd_valid && i_wr_valid);
  endproperty
  a_no_read_and_write :
  assert property (p_no_read_and_write);
`endif

endmodule

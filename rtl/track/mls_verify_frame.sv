// Frame strobes of one correlator group and the sample energy of its dwells.
module mls_verify_frame
  import mls_pkg::*;
  import mls_verify_pkg::*;
(
    input logic                             i_clk,
    input logic                             i_rst_n,
    input logic                             i_tick,
    input logic         [FRAME_W-1:0]       i_frame_cycle,
    input stime_t                           i_time,
    input sample_pair_t                     i_sample,
    input band_e                            i_band,
    input logic         [       31:0]       i_dwell,
    input logic                             i_init,         // first sample of the task's dwells
    input logic                             i_running,      // a later sample of them
    input logic                             i_cl_stage,
    input logic         [   BINS-1:0][31:0] i_carr_rate,
    input logic         [  BIN_W-1:0]       i_cm_bin,
    input logic                             i_hold_bin,     // every dwell at the bin of i_cm_bin

    // STROBES
    output logic        o_frame_first,  // sample opens a dwell
    output logic        o_frame_last,   // sample closes a dwell
    output logic        o_run,
    output logic        o_init,
    output logic        o_first,
    output logic        o_last,
    output logic        o_place,
    output logic [31:0] o_carr_rate,

    // ENERGY
    output logic   [ENERGY_W-1:0] o_dwell_energy,
    output logic                  o_dwell_bad,
    output stime_t                o_dwell_end
);

  // FRAME CONTROL
  logic             frame_run;
  logic             run_r;
  logic             init_r;
  logic             first_r;
  logic             last_r;
  logic             place_r;
  logic [     31:0] sample_count_r;
  logic [BIN_W-1:0] bin_count_r;
  logic [BIN_W-1:0] frame_bin;
  logic             held;
  logic [     31:0] rate_r;

  assign frame_run     = i_init || i_running;
  assign o_frame_first = i_init || (sample_count_r == '0);
  assign o_frame_last  = !i_init && (sample_count_r == i_dwell - 1'b1);
  assign frame_bin     = i_init ? '0 : bin_count_r;
  assign held          = i_cl_stage || i_hold_bin;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r          <= 1'b0;
      init_r         <= 1'b0;
      first_r        <= 1'b0;
      last_r         <= 1'b0;
      place_r        <= 1'b0;
      sample_count_r <= '0;
      bin_count_r    <= '0;
      rate_r         <= '0;
    end else if (i_tick) begin
      run_r   <= frame_run;
      init_r  <= i_init;
      first_r <= frame_run && o_frame_first;
      last_r  <= frame_run && o_frame_last;
      place_r <= frame_run && o_frame_first && i_cl_stage;
      rate_r  <= bin_rate(i_carr_rate, held ? i_cm_bin : frame_bin);
      if (i_init) begin
        sample_count_r <= 32'd1;
        bin_count_r    <= '0;
      end else if (frame_run) begin
        sample_count_r <= o_frame_last ? '0 : sample_count_r + 1'b1;
        if (o_frame_last) begin
          bin_count_r <= (bin_count_r == BIN_W'(BINS - 1)) ? '0 : bin_count_r + 1'b1;
        end
      end
    end
  end

  assign o_run       = run_r;
  assign o_init      = init_r;
  assign o_first     = first_r;
  assign o_last      = last_r;
  assign o_place     = place_r;
  assign o_carr_rate = rate_r;

  // DWELL ENERGY
  band_sample_t                sample;
  logic         [         9:0] sample_energy;
  logic         [ENERGY_W-1:0] energy_sum;
  logic                        bad_sum;
  logic         [ENERGY_W-1:0] energy_r;
  logic                        bad_r;
  logic         [ENERGY_W-1:0] dwell_energy_r;
  logic                        dwell_bad_r;
  stime_t                      dwell_end_r;

  assign sample        = (i_band == BAND_L2) ? i_sample.l2 : i_sample.l1;
  assign sample_energy = 10'(sample.i * sample.i) + 10'(sample.q * sample.q);
  assign energy_sum    = (first_r ? '0 : energy_r) + ENERGY_W'(sample_energy);
  assign bad_sum       = (first_r ? 1'b0 : bad_r) || sample.bad;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      energy_r       <= '0;
      bad_r          <= 1'b0;
      dwell_energy_r <= '0;
      dwell_bad_r    <= 1'b0;
      dwell_end_r    <= '0;
    end else if (run_r && (i_frame_cycle == FRAME_W'(1))) begin
      energy_r <= energy_sum;
      bad_r    <= bad_sum;
      if (last_r) begin
        dwell_energy_r <= energy_sum;
        dwell_bad_r    <= bad_sum;
        dwell_end_r    <= i_time;
      end
    end
  end

  assign o_dwell_energy = dwell_energy_r;
  assign o_dwell_bad    = dwell_bad_r;
  assign o_dwell_end    = dwell_end_r;

endmodule

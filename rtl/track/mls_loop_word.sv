// Channel words that the loop engine writes after a dump and at an applied load.
module mls_loop_word
  import mls_pkg::*;
  import mls_loop_pkg::*;
(
    input loop_word_t i_word,
    input stime_t     i_sample,

    // DUMP OUTCOME
    input logic                         i_good,
    input logic         [  COUNT_W-1:0] i_count,
    input logic         [RECOVER_W-1:0] i_state_dumps,
    input logic         [  COUNT_W-1:0] i_bump_early,
    input logic         [  COUNT_W-1:0] i_bump_late,
    input logic signed  [         31:0] i_pll,
    input logic         [          2:0] i_cn0_log2,
    input logic         [         15:0] i_cn0,
    input logic         [SUM_MAG_W-1:0] i_sum_mag,
    input logic         [         63:0] i_sum_pow,
    input logic                         i_rates,
    input logic                         i_third_order,
    input logic signed  [         31:0] i_freq,
    input logic signed  [         31:0] i_accel,
    input logic signed  [         31:0] i_code_int,
    input posted_load_t                 i_load,

    output loop_word_t        o_commit,
    output loop_word_t        o_skip,
    output loop_word_t        o_load,
    output logic       [15:0] o_cn0
);

  logic       window_end;
  logic [8:0] cn0_count_inc;

  // DUMP COMMIT
  always_comb begin
    cn0_count_inc         = 9'(i_word.cn0_count) + 9'd1;
    window_end            = i_good && (cn0_count_inc >= (9'd1 << i_cn0_log2));
    o_cn0                 = window_end ? i_cn0 : i_word.cn0;

    o_commit              = i_word;
    o_commit.load_pending = 1'b0;
    o_commit.prev_sample  = i_sample;
    o_commit.prev_valid   = i_good;
    o_commit.lock_count   = i_count;
    o_commit.state_dumps  = i_state_dumps;
    o_commit.bump_early   = i_bump_early;
    o_commit.bump_late    = i_bump_late;
    if (i_good) begin
      o_commit.prev_angle = i_pll;
      if (window_end) begin
        o_commit.cn0_count = '0;
        o_commit.sum_mag   = '0;
        o_commit.sum_pow   = '0;
        o_commit.cn0       = i_cn0;
      end else begin
        o_commit.cn0_count = cn0_count_inc[COUNT_W-1:0];
        o_commit.sum_mag   = i_sum_mag;
        o_commit.sum_pow   = i_sum_pow;
      end
    end
    if (i_rates) begin
      o_commit.carr_freq = i_freq;
      o_commit.code_int  = i_code_int;
      if (i_third_order) begin
        o_commit.carr_accel = i_accel;
      end
    end
  end

  // DROPPED DUMP AND APPLIED LOAD
  always_comb begin
    o_skip              = i_word;
    o_skip.prev_sample  = i_sample;

    o_load              = '0;
    o_load.load_pending = 1'b1;
    o_load.load_sample  = i_load.apply;
    o_load.prev_sample  = i_load.apply - 1'b1;
    o_load.carr_freq    = i_load.carr_rate;
    o_load.carr_base    = i_load.carr_rate;
    o_load.code_base    = i_load.code_rate;
  end

endmodule

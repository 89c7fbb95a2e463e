// Internal types and fixed constants of the loop and lock engine.
package mls_loop_pkg;

  import mls_pkg::*;

  // DATAPATH WIDTHS
  localparam int unsigned CORDIC_W = 36;
  localparam int unsigned CORDIC_ITER = 20;
  localparam int unsigned CORDIC_GUARD = 2;
  localparam int unsigned MAG_W = 34;
  localparam int unsigned MUL_A_W = 35;
  localparam int unsigned MUL_B_W = 32;
  localparam int unsigned LOG_W = 14;  // log2 in Q6.8
  localparam int unsigned SUM_MAG_W = 40;
  localparam int unsigned COUNT_W = 8;
  localparam int unsigned RECOVER_W = 16;

  // ARMS IN THE DUMP, I AT THE ARM AND Q AT THE ARM PLUS ARMS
  localparam int unsigned ARM_VE = 0;
  localparam int unsigned ARM_E = 1;
  localparam int unsigned ARM_P = 2;
  localparam int unsigned ARM_L = 3;
  localparam int unsigned ARM_VL = 4;

  // SECONDARY SYNC
  localparam int unsigned SIGNS = 32;  // prompt signs in a sync window
  localparam int unsigned SIGN_COUNT_W = 6;
  localparam int unsigned SEC_W = 11;
  localparam int unsigned MISMATCH_W = 6;
  localparam int unsigned SEC_MIN_E1 = 25;  // shortest E1 table, read circularly under the window

  // BUMP-JUMP
  localparam logic signed [7:0] HALF_CHIP = 8'sd8;  // code step in sixteenths of a chip

  // FIXED CONSTANTS
  localparam logic signed [31:0] GAIN_INV = 32'sd1304065748;  // 1/K of 20 iterations, Q1.31
  localparam logic signed [31:0] DB_PER_OCTAVE = 32'sd771;  // 10 log10(2), Q8.8
  localparam logic signed [31:0] QUOT_ONE = 32'sd1073741824;  // 1.0 in Q2.30

  // PROGRAM SCHEDULE
  // An S_ step issues an operation and an R_ step is the cycle its result appears.
  localparam int unsigned STEP_W = 7;
  localparam int unsigned CORDIC_LATENCY = CORDIC_ITER + 1;
  localparam int unsigned MUL_LATENCY = 4;
  localparam int unsigned LOG_LATENCY = 2;
  localparam int unsigned S_VEC_E = 0;
  localparam int unsigned S_DECIDE = 1;
  localparam int unsigned S_VEC_L = 1;
  localparam int unsigned S_VEC_P = 2;
  localparam int unsigned S_VEC_VE = 3;
  localparam int unsigned S_VEC_VL = 4;
  localparam int unsigned R_E = S_VEC_E + CORDIC_LATENCY;
  localparam int unsigned R_L = S_VEC_L + CORDIC_LATENCY;
  localparam int unsigned R_P = S_VEC_P + CORDIC_LATENCY;
  localparam int unsigned R_VE = S_VEC_VE + CORDIC_LATENCY;
  localparam int unsigned R_VL = S_VEC_VL + CORDIC_LATENCY;
  localparam int unsigned S_ADD_SUM = R_L;
  localparam int unsigned S_ADD_DIF = R_P;
  localparam int unsigned S_DIV_DLL = S_ADD_DIF + 1;
  localparam int unsigned R_DLL = S_DIV_DLL + CORDIC_LATENCY;
  localparam int unsigned S_ADD_FLL = S_ADD_DIF + 1;
  localparam int unsigned S_MUL_GAIN = R_P;
  localparam int unsigned R_GAIN = S_MUL_GAIN + MUL_LATENCY;
  localparam int unsigned S_MUL_K0 = S_MUL_GAIN + 1;
  localparam int unsigned S_MUL_K1 = S_MUL_GAIN + 2;
  localparam int unsigned S_MUL_K2 = S_MUL_GAIN + 3;
  localparam int unsigned S_MUL_POW = R_GAIN;
  localparam int unsigned S_DIV_PLI = R_GAIN;
  localparam int unsigned R_COS = S_DIV_PLI + CORDIC_LATENCY;
  localparam int unsigned S_ADD_MAG = R_GAIN;
  localparam int unsigned S_MUL_KF = S_MUL_POW + 1;
  localparam int unsigned S_MUL_MU = S_MUL_KF + 1;
  localparam int unsigned S_ADD_ACCEL = S_MUL_K2 + MUL_LATENCY;
  localparam int unsigned S_ADD_W1 = S_ADD_ACCEL + 1;
  localparam int unsigned S_ADD_W2 = S_ADD_W1 + 1;
  localparam int unsigned S_ADD_W3 = S_ADD_W2 + 1;
  localparam int unsigned S_ADD_CARR = S_ADD_W3 + 1;
  localparam int unsigned S_ADD_DELTA = S_ADD_CARR + 1;
  localparam int unsigned S_MUL_AID = S_ADD_DELTA + 1;
  localparam int unsigned S_ADD_POW = S_ADD_DELTA + 1;
  localparam int unsigned S_ADD_VAR = S_ADD_POW + 1;
  localparam int unsigned S_LOG_MU2 = S_ADD_VAR + 1;
  localparam int unsigned S_LOG_VAR = S_LOG_MU2 + 1;
  localparam int unsigned S_ADD_CODE1 = S_MUL_AID + MUL_LATENCY;
  localparam int unsigned S_ADD_DL = S_LOG_VAR + LOG_LATENCY;
  localparam int unsigned S_MUL_DB = S_ADD_DL + 1;
  localparam int unsigned S_ADD_CN0 = S_MUL_DB + MUL_LATENCY;
  localparam int unsigned S_MUL_D0 = R_DLL;
  localparam int unsigned S_MUL_D1 = R_DLL + 1;
  localparam int unsigned S_MUL_COS = R_COS;
  localparam int unsigned S_ADD_INT = S_MUL_D1 + MUL_LATENCY;
  localparam int unsigned S_ADD_CODE2 = S_ADD_INT + 1;
  localparam int unsigned S_ADD_PLI = S_MUL_COS + MUL_LATENCY;
  localparam int unsigned S_ADD_CODE = S_ADD_PLI + 1;
  localparam int unsigned S_COMMIT = S_ADD_CODE + 1;

  typedef enum logic [1:0] {
    CORDIC_ATAN2  = 2'd0,
    CORDIC_COSTAS = 2'd1,
    CORDIC_DIVIDE = 2'd2
  } cordic_op_e;

  typedef enum logic [1:0] {
    SHIFT_8  = 2'd0,
    SHIFT_29 = 2'd1,
    SHIFT_31 = 2'd2,
    SHIFT_32 = 2'd3
  } mul_shift_e;

  typedef enum logic [1:0] {
    ADD_SAT32  = 2'd0,
    ADD_WRAP32 = 2'd1,
    ADD_WIDE   = 2'd2
  } add_mode_e;

  // LOOP PROFILE
  typedef struct packed {
    logic signed [31:0] pll_k0;
    logic signed [31:0] pll_k1;
    logic signed [31:0] pll_k2;
    logic signed [31:0] fll_k;
    logic signed [31:0] dll_k0;
    logic signed [31:0] dll_k1;
    logic signed [31:0] aid_ratio;
    logic               third_order;
  } loop_profile_t;

  // LOCK SETTINGS
  typedef struct packed {
    logic signed [15:0] lock_pli;
    logic signed [15:0] loss_pli;
    logic [31:0]        prompt_min;
    logic [COUNT_W-1:0] lock_dumps;
    logic [COUNT_W-1:0] loss_dumps;
    logic [2:0]         cn0_log2;
    logic signed [15:0] cn0_offset;
    logic [31:0]        slip_thr;
  } lock_cfg_t;

  // RECOVERY SETTINGS
  typedef struct packed {
    logic [RECOVER_W-1:0] coast_window;
    logic [COUNT_W-1:0]   return_dumps;
    logic [RECOVER_W-1:0] pullin_limit;
    logic [RECOVER_W-1:0] reacq_timeout;
    logic [COUNT_W-1:0]   reacq_attempts;
    logic [COUNT_W-1:0]   bump_limit;      // 0 turns bump-jump off
  } recover_cfg_t;

  // CHANNEL WORD OF THE STATE RAM
  typedef struct packed {
    logic                 load_pending;
    stime_t               load_sample;
    stime_t               prev_sample;
    logic                 prev_valid;
    logic [31:0]          prev_angle;
    logic signed [31:0]   carr_freq;
    logic signed [31:0]   carr_accel;
    logic signed [31:0]   code_int;
    logic signed [31:0]   carr_base;
    logic signed [31:0]   code_base;
    logic [COUNT_W-1:0]   lock_count;
    logic [RECOVER_W-1:0] state_dumps;   // kept dumps in the current recovery step
    logic [COUNT_W-1:0]   bump_early;
    logic [COUNT_W-1:0]   bump_late;
    logic [COUNT_W-1:0]   cn0_count;
    logic [SUM_MAG_W-1:0] sum_mag;
    logic [63:0]          sum_pow;
    logic [15:0]          cn0;
  } loop_word_t;

  // SYNC WORD OF A CHANNEL
  typedef struct packed {
    logic                    sync;
    logic                    sec_invert;
    logic [SEC_W-1:0]        sec_shift;    // added to the lane's secondary index at sync
    logic [SIGNS-1:0]        sign_window;  // bit 31 newest
    logic [SIGN_COUNT_W-1:0] sign_count;
    logic [SEC_W-1:0]        sign_index;   // secondary index of the dump of the newest sign
  } sync_word_t;

  typedef struct packed {
    logic                  invert;
    logic [SEC_W-1:0]      shift;
    logic [SEC_W-1:0]      offset;
    logic [MISMATCH_W-1:0] mismatches;
  } sync_result_t;

  // LOAD POSTED TO A LANE, KEPT UNTIL ITS REPORT
  typedef struct packed {
    stime_t      apply;
    logic [31:0] carr_rate;
    logic [31:0] code_rate;
  } posted_load_t;

  // RELOAD REPORT OF THE DMA
  typedef struct packed {
    chan_t channel;
    logic ok;
    stime_t sample;
  } reload_report_t;

  // A parity error counts as persistent only in an integration that begins this many samples
  // after a reload, because the lane still refetches the bad words in its first passes after it.
  localparam int unsigned RELOAD_GUARD = 16;

  // ERROR CAUSES
  localparam logic [31:0] CAUSE_RELOAD_FAIL = 32'd1;
  localparam logic [31:0] CAUSE_PARITY = 32'd2;
  localparam logic [31:0] CAUSE_RELOAD_LIMIT = 32'd3;
  localparam logic [31:0] CAUSE_LENGTHS = 32'd4;

endpackage

// Types and sizes of the verification unit.
package mls_verify_pkg;

  import mls_pkg::*;

  // SIZES
  localparam int unsigned PIPES = 4;
  localparam int unsigned GROUPS = 8;
  localparam int unsigned CELLS = 8;
  localparam int unsigned CELL_W = 3;
  localparam int unsigned GROUP_W = 3;
  localparam int unsigned ACC_W = 28;
  localparam int unsigned ENERGY_W = 44;
  localparam int unsigned POWER_W = 56;
  localparam int unsigned WORD_W = 9;
  localparam int unsigned CACHE_WORDS = 3;
  localparam int unsigned QUEUE_DEPTH = 2;
  localparam int unsigned DWELL_MAX = 15;
  localparam int unsigned START_LEAD_RESET = 16;
  localparam int unsigned REACQ_DWELL_RESET = 163680;  // one L1C code period at 16.368 MHz
  localparam int unsigned REACQ_DWELL_L2_RESET = 327360;  // one CM period at 16.368 MHz
  localparam int unsigned REACQ_DWELL_E1_RESET = 65472;  // one E1C period at 16.368 MHz
  localparam int unsigned REACQ_STEP_RESET = 13120;  // 50 Hz at 16.368 MHz
  localparam int unsigned REACQ_M_RESET = 2;
  localparam int unsigned REACQ_N_RESET = 3;
  localparam int unsigned REACQ_THR_RESET = 128;  // 8.0 in Q4.4
  localparam int unsigned FLOOR_GAIN = 225;  // mean of c^2 + s^2 over the carrier table
  localparam int unsigned SCALE_W = 18;  // Q4.4 threshold times FLOOR_GAIN, 5/2 of it for E1
  localparam int unsigned BINS = 3;  // candidate bin and its two neighbours
  localparam int unsigned BIN_W = 2;
  localparam int unsigned ALIGN_W = 47;  // samples to the next code period, quotient width
  localparam int unsigned OFFSET_W = 7;  // cell offset in sixteenths, -40 to +30
  localparam int unsigned ROUND_W = 4;  // dwells in a round or a sweep

  typedef logic signed [OFFSET_W-1:0] offset_t;  // sixteenths of a chip

  // CL STAGE
  localparam int unsigned CL_PERIODS = 75;  // CM periods in the CL code
  localparam int unsigned CL_PERIOD_W = 7;
  localparam int unsigned SWEEP_DWELLS = 10;  // dwells that test every CL candidate once
  localparam int unsigned CL_DWELL_MIN = 256;
  localparam int unsigned CL_START_LEAD = 128;  // samples added to START_LEAD for the placements
  localparam int unsigned CL_LEAN = 4;  // sixteenths from the CM cell toward its stronger neighbour
  localparam logic [31:0] L2_PER_L1 = 32'd3346727763;  // 60/77 in units of 2^-32
  localparam int unsigned JUMP_TAG_W = GROUP_W + CELL_W;

  // CODE PHASE OF ONE CORRELATOR
  typedef struct packed {
    logic [CHIP_W-1:0] chip;
    logic [31:0]       frac;
    logic [5:0]        chip_mod33;
  } code_phase_t;

  // STATE RAM WORD
  typedef struct packed {
    logic [31:0]             carr_frac;
    code_phase_t             code;
    logic                    lfsr_valid;  // state known, clear behind the first period start
    logic [31:0]             lfsr;
    logic [19:0]             lfsr_count;  // CL chips since CL_INIT
    logic signed [ACC_W-1:0] acc_i;
    logic signed [ACC_W-1:0] acc_q;
  } cell_state_t;

  // GROUP CONTROL FOR ONE FRAME
  typedef struct packed {
    logic                   run;
    logic                   init;            // load the start phase instead of the RAM word
    logic                   place;           // load each cell's generator from cell_lfsr
    logic                   common_offset;   // every cell at the base phase
    logic                   dwell_first;
    logic                   dwell_last;
    band_e                  band;
    logic                   composite;       // CM or CL on composite chips
    logic                   e1;              // E1C replica of levels 1 and 2
    logic [1:0]             spacing;         // cell offset is (k - 4) << spacing sixteenths
    offset_t                centre;          // added to every cell offset
    logic                   cl;
    logic [31:0]            lfsr_taps;
    logic [31:0]            lfsr_init;       // state after a reload
    logic [31:0]            lfsr_start;      // state of every cell at the first dwell
    logic [19:0]            count_start;
    logic [19:0]            cl_len;
    logic [31:0]            carr_rate;
    logic [31:0]            code_rate;
    logic [CHIP_W-1:0]      code_len;
    logic [31:0]            base_carr_frac;
    code_phase_t            base_code;
    logic [CELLS-1:0][31:0] cell_lfsr;
    logic [CELLS-1:0][19:0] cell_count;
  } group_ctl_t;

  typedef struct packed {
    logic              valid;
    logic [WORD_W-1:0] word;
    logic [31:0]       pilot;
  } cache_entry_t;

  typedef cache_entry_t [CACHE_WORDS-1:0] group_cache_t;

  typedef struct packed {
    logic [CELL_W-1:0]       index;
    logic signed [ACC_W-1:0] acc_i;
    logic signed [ACC_W-1:0] acc_q;
  } cell_result_t;

  // CELL SPACING SHIFTS
  localparam logic [1:0] SPACING_CONFIRM = 2'd0;  // 1/16 chip
  localparam logic [1:0] SPACING_REACQ = 2'd2;  // 1/4 chip
  localparam logic [1:0] SPACING_COMPOSITE = 2'd3;  // 1/2 composite chip
  localparam logic [1:0] SPACING_FINE = 2'd0;  // 1/16 chip, fine dwell of a pilot search
  localparam logic [1:0] SPACING_FINE_COMPOSITE = 2'd1;  // 1/8 composite chip, of a CL search

  // STORED ESTIMATE
  // The fields of an estimate that a reacquisition or a handover reads. The
  // secondary index and the generator states are not stored, because a task
  // places its generators from the chip and the CL count.
  typedef struct packed {
    stime_t sample;
    logic signed [31:0] carr_cycles;
    logic [31:0]        carr_frac;
    logic [31:0]        carr_rate;
    logic [EPOCH_W-1:0] epoch;
    logic [CHIP_W-1:0]  chip;
    logic [31:0]        code_frac;
    logic [31:0]        code_rate;
    logic [19:0]        cl_count;
  } stored_est_t;

  // CONFIRMATION TASK
  typedef struct packed {
    logic [7:0]                         id;
    chan_t                              channel;
    band_e                              band;
    acq_signal_e                        signal_type;
    logic [31:0]                        half_bin_word;  // fixed at the job's push
    logic [31:0]                        carr_word;
    logic [31:0]                        code_rate;
    logic [31:0]                        dwell;
    logic [39:0]                        step;
    logic [3:0]                         confirm_m;
    logic [3:0]                         confirm_n;
    logic [7:0]                         confirm_thr;    // Q4.4
    logic [19:0]                        cl_chip;        // first CL chip of a CL job's replica
    stime_t                             start;          // capture start
    logic [3:0]                         count;
    logic [CANDIDATES-1:0][POINT_W-1:0] cand_points;
    logic [CANDIDATES-1:0][7:0]         cand_bins;
  } confirm_task_t;

  // REACQUISITION SETTINGS
  typedef struct packed {
    logic [31:0] dwell;      // L1C pilot
    logic [31:0] dwell_l2;   // CL
    logic [31:0] dwell_e1;   // E1C
    logic [31:0] step;       // carrier word between Doppler offsets
    logic [3:0]  m;
    logic [3:0]  n;
    logic [7:0]  threshold;  // Q4.4
  } reacq_cfg_t;

  // SEQUENCER STATES
  typedef enum logic [2:0] {
    PROP_IDLE,
    PROP_MULTIPLY,
    PROP_SUM,
    PROP_EPOCH,
    PROP_MOD33,
    PROP_ALIGN_SET,
    PROP_ALIGN,
    PROP_DONE
  } prop_state_e;

  // CL placement of a CL search
  typedef enum logic [2:0] {
    PLACE_IDLE,
    PLACE_PRODUCT,
    PLACE_SUM,
    PLACE_REDUCE,
    PLACE_REQUEST,
    PLACE_WAIT
  } place_state_e;

  typedef enum logic [4:0] {
    TASK_IDLE,
    TASK_SETUP,
    TASK_RATES,
    TASK_WAIT_CODE,
    TASK_PROP_START,
    TASK_ALIGN,
    TASK_PROP_BASE,
    TASK_FETCH,
    TASK_ARM,
    TASK_DWELL,
    TASK_PROP_LOAD,
    TASK_STEP,
    TASK_LOAD,
    TASK_EVENT,
    TASK_CL_ENTER,
    TASK_CL_SETUP,
    TASK_CL_PROP,
    TASK_CL_PLACE,
    TASK_CL_ARM,
    TASK_CL_DWELL,
    TASK_ABORT,
    TASK_RELOAD
  } task_state_e;

  // ABORT REASONS
  localparam logic [1:0] ABORT_PENDING = 2'd0;
  localparam logic [1:0] ABORT_STOPPED = 2'd1;
  localparam logic [1:0] ABORT_TARGET = 2'd2;

  // EVENT FLAGS
  localparam int unsigned FLAG_CONFIRMED = 0;
  localparam int unsigned FLAG_UNSUPPORTED = 1;
  localparam int unsigned FLAG_BAD_SETTING = 2;
  localparam int unsigned FLAG_BIN_BELOW = 3;
  localparam int unsigned FLAG_BIN_ABOVE = 7;
  localparam int unsigned ARG_CODE_FAULT = 15;  // bit of argument 0
  localparam int unsigned PARITY_EVENTS = 2;  // parity events a task can raise

  // BIN RATE
  // A two-bit bin index can name a fourth bin, which never occurs. It reads the
  // last bin so that no read passes the end of the array.
  function automatic logic [31:0] bin_rate(input logic [BINS-1:0][31:0] rates,
                                           input logic [BIN_W-1:0] bin);
    logic [31:0] rate;
    case (bin)
      2'd0:    rate = rates[0];
      2'd1:    rate = rates[1];
      default: rate = rates[2];
    endcase
    return rate;
  endfunction

endpackage

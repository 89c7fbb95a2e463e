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
  localparam int unsigned FLOOR_GAIN = 225;  // mean of c^2 + s^2 over the carrier table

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
    logic signed [ACC_W-1:0] acc_i;
    logic signed [ACC_W-1:0] acc_q;
  } cell_state_t;

  // GROUP CONTROL FOR ONE FRAME
  typedef struct packed {
    logic              run;
    logic              init;            // load the start phase instead of the RAM word
    logic              dwell_first;
    logic              dwell_last;
    band_e             band;
    logic [31:0]       carr_rate;
    logic [31:0]       code_rate;
    logic [CHIP_W-1:0] code_len;
    logic [31:0]       base_carr_frac;
    code_phase_t       base_code;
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

  // CONFIRMATION TASK
  typedef struct packed {
    acq_result_t result;
    acq_job_t    job;
  } confirm_task_t;

  // SEQUENCER STATES
  typedef enum logic [2:0] {
    PROP_IDLE,
    PROP_MULTIPLY,
    PROP_SUM,
    PROP_EPOCH,
    PROP_MOD33,
    PROP_DONE
  } prop_state_e;

  typedef enum logic [3:0] {
    TASK_IDLE,
    TASK_SETUP,
    TASK_RATES,
    TASK_WAIT_CODE,
    TASK_PROP_START,
    TASK_FETCH,
    TASK_ARM,
    TASK_DWELL,
    TASK_PROP_LOAD,
    TASK_LOAD,
    TASK_EVENT
  } task_state_e;

  // EVENT FLAGS
  localparam int unsigned FLAG_CONFIRMED = 0;
  localparam int unsigned FLAG_UNSUPPORTED = 1;
  localparam int unsigned FLAG_BAD_SETTING = 2;

endpackage

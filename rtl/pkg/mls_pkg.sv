// Shared types, record layouts, event codes and register offsets of the baseband.
package mls_pkg;

  // FRAME AND SIZES
  localparam int unsigned FRAME_CYCLES = 22;
  localparam int unsigned LANES = 2;
  localparam int unsigned SLOTS = 16;
  localparam int unsigned MAX_CHANNELS = 32;
  localparam int unsigned CHAN_W = 5;
  localparam int unsigned SLOT_W = 4;
  localparam int unsigned FRAME_W = 5;
  localparam int unsigned POINT_W = 16;  // index of up to 65,536 points
  localparam int unsigned CHIP_W = 15;  // composite L2C chip index of up to 20,459
  localparam int unsigned EPOCH_W = 16;
  localparam int unsigned CL_COUNT_W = 20;
  localparam int unsigned LEVEL_W = 5;  // odd levels -15..+15
  localparam int unsigned TIME_W = 64;
  localparam int unsigned FIFO_DEPTH = 16;
  localparam int unsigned FIFO_PRIME = 8;
  localparam int unsigned ARMS = 6;
  localparam int unsigned ACCS = 12;
  localparam int unsigned CODE_WORD_CHIPS = 32;
  localparam int unsigned SEC_WORDS = 32;  // 2,048 secondary bits per channel
  localparam int unsigned JOB_QUEUE_DEPTH = 8;
  localparam int unsigned CANDIDATES = 8;
  localparam int unsigned CORRELATORS = 64;
  localparam int unsigned PROFILES = 4;
  localparam int unsigned UPDATE_DELAY_RESET = 400;
  localparam int unsigned AXI_ADDR_W = 40;
  localparam int unsigned HIST_LEN_W = 24;
  localparam int unsigned HIST_SEL_W = 6;
  localparam int unsigned BLANK_HOLD_W = 16;
  localparam int unsigned REG_ADDR_W = 16;
  localparam int unsigned SET_SAMPLE_W = 16;  // boundary sample bits that name a dump to the loop engine

  // LFSR JUMP ENGINE
  localparam int unsigned JUMP_STAGES = 20;  // positions up to 2^20 - 1
  localparam int unsigned JUMP_LATENCY_MAX = 512;  // cycles from acceptance to response
  localparam int unsigned L2C_STEP_LEAD = 128;  // samples from an L2C step's jump request to its apply
  localparam int unsigned L2C_STEP_LEAD_W = 7;
  localparam int unsigned RELOAD_LIMIT = 8;  // successful reloads without a clean epoch

  // SCALAR TYPES
  typedef logic signed [LEVEL_W-1:0] level_t;
  typedef logic [TIME_W-1:0] stime_t;
  typedef logic [CHAN_W-1:0] chan_t;

  typedef enum logic {
    BAND_L1 = 1'b0,
    BAND_L2 = 1'b1
  } band_e;

  typedef enum logic [1:0] {
    SIG_L1C = 2'd0,
    SIG_L2C = 2'd1,
    SIG_E1  = 2'd2   // Galileo E1 OS, E1C pilot and E1B data
  } signal_e;

  typedef enum logic [1:0] {
    ACQ_PILOT = 2'd0,
    ACQ_CM    = 2'd1,
    ACQ_CL    = 2'd2,
    ACQ_E1C   = 2'd3
  } acq_signal_e;

  typedef enum logic [2:0] {
    ST_IDLE    = 3'd0,
    ST_PULL_IN = 3'd1,
    ST_TRACK   = 3'd2,
    ST_COAST   = 3'd3,
    ST_REACQ   = 3'd4,
    ST_LOST    = 3'd5,
    ST_ERROR   = 3'd6
  } chan_state_e;

  typedef enum logic [2:0] {
    BAND_OFF   = 3'd0,
    BAND_PRIME = 3'd1,
    BAND_RUN   = 3'd2,
    BAND_TRIM  = 3'd3,
    BAND_FLUSH = 3'd4
  } band_state_e;

  // CARRIER TABLE
  // round(15 cos(2 pi (k + 0.5) / 32)) at the first eight bin centres, rounded half away from zero
  function automatic logic signed [4:0] carrier_octant(input logic [2:0] index);
    logic signed [4:0] value;
    case (index)
      3'd0: value = 5'sd15;
      3'd1: value = 5'sd14;
      3'd2: value = 5'sd13;
      3'd3: value = 5'sd12;
      3'd4: value = 5'sd10;
      3'd5: value = 5'sd7;
      3'd6: value = 5'sd4;
      default: value = 5'sd1;
    endcase
    return value;
  endfunction

  function automatic logic signed [4:0] carrier_cos(input logic [4:0] index);
    logic signed [4:0] magnitude;
    logic        [2:0] folded;
    folded    = index[3] ? (3'd7 - index[2:0]) : index[2:0];
    magnitude = carrier_octant(folded);
    return (index[4] ^ index[3]) ? -magnitude : magnitude;
  endfunction

  // The sine is the cosine a quarter turn earlier
  function automatic logic signed [4:0] carrier_sin(input logic [4:0] index);
    return carrier_cos(index - 5'd8);
  endfunction

  // SAMPLE BUS
  typedef struct packed {
    level_t i;
    level_t q;
    logic   bad;  // gap, slip, band down or band disabled
  } band_sample_t;

  typedef struct packed {
    band_sample_t l2;
    band_sample_t l1;
  } sample_pair_t;

  // CHANNEL SETTINGS
  typedef struct packed {
    signal_e           signal_type;
    band_e             band;
    logic [3:0]        arm_s1;         // sixteenths of a chip, 1..8
    logic [4:0]        arm_s2;         // sixteenths of a chip, s1..16
    logic [1:0]        profile;
    logic              auto_handover;
    chan_t             pair;           // L1C channel that aids this L2C channel
    logic [CHIP_W-1:0] code_len;       // primary chips (L1C, E1) or CM chips (L2C)
    logic [CHIP_W-1:0] dump_chips;
    logic [10:0]       sec_len;        // secondary bits, 0 for none
    logic [31:0]       cm_taps;
    logic [31:0]       cm_init;
    logic [31:0]       cl_taps;
    logic [31:0]       cl_init;
    logic [19:0]       cl_len;         // CL short cycle in chips
  } chan_cfg_t;

  typedef struct packed {
    logic [32:0] tmboc_mask;
    logic [31:0] update_delay;
    logic [1:0]  band_enable;
    logic [1:0]  band_format;       // 0 offset binary, 1 sign-magnitude
    logic [31:0] half_bin_word;
    logic [31:0] half_bin_word_e1;
    stime_t      snap_epoch;
    logic [31:0] snap_period;
    logic        snap_enable;
  } glb_cfg_t;

  // FRONT-END CONDITIONING
  typedef struct packed {
    logic [HIST_LEN_W-1:0]   hist_len;      // samples per window, 0 stops
    logic                    hist_restart;  // HIST_LEN written in this cycle
    logic                    hist_release;  // HIST_STATUS ready bit cleared in this cycle
    logic [HIST_SEL_W-1:0]   hist_sel;
    logic                    blank_enable;
    logic [LEVEL_W-1:0]      blank_level;
    logic [BLANK_HOLD_W-1:0] blank_hold;
  } fe_cfg_t;

  // CHANNEL STATE AT A SAMPLE
  typedef struct packed {
    logic signed [31:0] carr_cycles;
    logic [31:0]        carr_frac;
    logic [31:0]        carr_rate;
    logic [EPOCH_W-1:0] epoch;
    logic [CHIP_W-1:0]  chip;
    logic [31:0]        code_frac;
    logic [31:0]        code_rate;
    logic [5:0]         chip_mod33;
    logic [10:0]        sec_index;
    logic [31:0]        cm_state;
    logic [31:0]        cl_state;
    logic [19:0]        cl_count;
  } chan_phase_t;

  typedef struct packed {
    chan_state_e state;
    logic        slip;        // cycle slip since the last measurement
    logic        sync;        // secondary code resolved and wiped
    logic        sec_invert;  // secondary polarity found at sync
  } chan_status_t;

  // LANE TO LOOP ENGINE
  typedef struct packed {
    chan_t                 channel;
    stime_t sample;                    // last sample of the integration
    logic [ACCS-1:0][31:0] acc;        // I of VE, E, P, L, VL, D at 0..5, their Q at 6..11
    logic                  fe_fault;   // bad band sample in the integration
    logic                  parity;
    logic                  reload;     // code reload pending or failed during the integration
    logic                  saturated;
    chan_phase_t           phase;      // state after the last sample
    chan_status_t          status;
  } dump_t;

  // LOOP ENGINE TO LANE
  typedef struct packed {
    stime_t            apply;
    logic              set_rates;
    logic [31:0]       carr_rate;
    logic [31:0]       code_rate;
    logic              step;
    logic signed [7:0] step_sixteenths;
    logic              load;
    chan_phase_t       phase;
    chan_status_t      status;
  } pend_update_t;

  // LANE TO TIME BASE
  typedef struct packed {
    chan_t              channel;
    logic [EPOCH_W-1:0] epoch;
    logic [CHIP_W-1:0]  chip;
    logic [15:0]        chip_frac;
    logic signed [31:0] carr_cycles;
    logic [15:0]        carr_frac;
    logic [31:0]        carr_rate;
    logic [31:0]        code_rate;
    chan_status_t       status;
    logic               last_dump_bad;
    logic               discontinuous;
    logic               band_slip;      // bad band sample since the integration that entered TRACK
  } snap_t;

  // ACQUISITION JOB
  typedef struct packed {
    logic [7:0]        id;
    chan_t             channel;
    band_e             band;
    acq_signal_e       signal_type;
    logic              half_bin;
    logic [31:0]       half_bin_word;  // offset fixed at the push, zero without half_bin
    logic              reuse_capture;
    logic              confirm;
    logic [2:0]        cap_shift;
    logic [31:0]       carr_word;
    logic [31:0]       code_rate;
    logic [31:0]       dwell;          // samples in the dwell
    logic [39:0]       step;           // points per sample, 2^-32
    logic [8:0]        bin_count;
    logic signed [7:0] bin_first;
    logic [15:0]       thr_floor;      // Q8.8
    logic [15:0]       thr_second;     // Q8.8
    logic [15:0]       window;         // exclusion window in points
    logic [3:0]        confirm_m;
    logic [3:0]        confirm_n;
    logic [7:0]        confirm_thr;    // Q4.4
    logic [19:0]       cl_chip;        // first CL chip of a CL job's replica
  } acq_job_t;

  typedef struct packed {
    logic [POINT_W-1:0] code_point;
    logic signed [7:0]  bin;
    logic [7:0]         exponent;    // power exponent, 2 * block exponent
    logic [15:0]        power;
  } candidate_t;

  typedef struct packed {
    logic [7:0]                  id;
    chan_t                       channel;
    stime_t                      start;
    logic                        capture_bad;
    logic                        aborted;
    logic                        pass_floor;
    logic                        pass_second;
    logic [3:0]                  count;
    logic [63:0]                 floor_sum;
    logic [7:0]                  floor_exponent;
    logic [31:0]                 saturated;       // components clamped in the job's transforms
    logic [CANDIDATES-1:0][63:0] cands;           // candidate_t, zero-extended
  } acq_result_t;

  // VERIFICATION TO LOOP ENGINE
  typedef enum logic [1:0] {
    TASK_CONFIRM  = 2'd0,
    TASK_HANDOVER = 2'd1,
    TASK_REACQ    = 2'd2
  } task_e;

  typedef struct packed {
    chan_t       channel;
    task_e       kind;
    stime_t      apply;
    chan_phase_t phase;
  } state_load_t;

  // end of a handover task, with or without a posted load
  typedef struct packed {
    chan_t target;
    logic  loaded;
  } handover_end_t;

  typedef struct packed {
    chan_t          channel;
    stime_t sample;           // estimate valid at this sample
    chan_phase_t    phase;
  } estimate_t;

  // EVENTS
  typedef enum logic [7:0] {
    EV_ACQ_RESULT     = 8'h01,
    EV_CONFIRM        = 8'h02,
    EV_LOSS_OF_LOCK   = 8'h03,
    EV_LOST           = 8'h04,
    EV_LOAD_LATE      = 8'h05,
    EV_UPDATE_LATE    = 8'h06,
    EV_HANDOVER_ABORT = 8'h07,
    EV_HANDOVER_DONE  = 8'h08,
    EV_REACQ_DONE     = 8'h09,
    EV_PARITY         = 8'h0A,
    EV_RELOAD_FAIL    = 8'h0B,
    EV_LOAD_DONE      = 8'h0C,
    EV_LOAD_ERROR     = 8'h0D,
    EV_FE_SLIP        = 8'h0E,
    EV_FE_DOWN        = 8'h0F,
    EV_SYNC           = 8'h10,
    EV_CYCLE_SLIP     = 8'h11,
    EV_SNAP_DROP      = 8'h12,
    EV_TRACK          = 8'h13,
    EV_JOB_ABORTED    = 8'h14,
    EV_LOAD_REFUSED   = 8'h15,
    EV_CHAN_ERROR     = 8'h16,
    EV_CL_DONE        = 8'h1A,
    EV_HANDOVER_CM    = 8'h1B
  } event_code_e;

  typedef struct packed {
    event_code_e      code;
    logic [7:0]       channel;  // 8'hFF for none
    logic [7:0]       id;
    logic [7:0]       flags;
    stime_t sample;
    logic [3:0][31:0] args;
  } event_t;

  // RECORDS
  localparam int unsigned MEAS_BEATS = 8;
  localparam int unsigned CORR_BEATS = 16;
  localparam int unsigned EVENT_BEATS = 16;
  localparam logic [7:0] REC_MEAS = 8'h01;
  localparam logic [7:0] REC_CORR = 8'h02;
  localparam logic [7:0] REC_EVENT = 8'h03;

  typedef enum logic [1:0] {
    RING_MEAS  = 2'd0,
    RING_CORR  = 2'd1,
    RING_EVENT = 2'd2
  } ring_e;

  typedef logic [MEAS_BEATS-1:0][63:0] meas_rec_t;
  typedef logic [CORR_BEATS-1:0][63:0] corr_rec_t;
  typedef logic [EVENT_BEATS-1:0][63:0] event_rec_t;

  // CODE MEMORY ACCESS
  typedef struct packed {
    logic [31:0] pilot;
    logic [31:0] data;
  } code_word_t;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [8:0]        word;  // primary words from 0, secondary words after CODE_WORDS
  } code_addr_t;

  // INTERNAL REGISTER BUS
  typedef struct packed {
    logic        valid;  // one-cycle request
    logic        write;
    logic [11:0] addr;   // byte offset inside the unit window
    logic [31:0] wdata;
    logic [3:0]  wstrb;
  } reg_req_t;

  typedef struct packed {
    logic        ready;  // response, one or more cycles after the request
    logic        error;
    logic [31:0] rdata;
  } reg_rsp_t;

  // CHANNEL COMMANDS
  typedef enum logic [1:0] {
    CMD_NONE  = 2'd0,
    CMD_STOP  = 2'd1,
    CMD_START = 2'd2   // state load from the command registers
  } chan_cmd_e;

  typedef struct packed {
    chan_t       channel;
    chan_cmd_e   op;
    stime_t      stamp;    // sample index at the command
    chan_phase_t phase;
  } chan_cmd_t;

  // REGISTER MAP
  localparam logic [15:0] REG_ID = 16'h0000;
  localparam logic [15:0] REG_PARAMS = 16'h0004;
  localparam logic [15:0] REG_CODE_CHIPS = 16'h0008;
  localparam logic [15:0] REG_CTRL = 16'h0010;
  localparam logic [15:0] REG_STATUS = 16'h0014;
  localparam logic [15:0] REG_TIME_LO = 16'h0018;
  localparam logic [15:0] REG_TIME_HI = 16'h001C;
  localparam logic [15:0] REG_IRQ_STATUS = 16'h0020;
  localparam logic [15:0] REG_IRQ_ENABLE = 16'h0024;
  localparam logic [15:0] REG_ERR_STATUS = 16'h0028;
  localparam logic [15:0] REG_UPDATE_DELAY = 16'h0030;
  localparam logic [15:0] REG_TMBOC_LO = 16'h0034;
  localparam logic [15:0] REG_TMBOC_HI = 16'h0038;
  localparam logic [15:0] REG_SNAP_EPOCH_LO = 16'h0040;
  localparam logic [15:0] REG_SNAP_EPOCH_HI = 16'h0044;
  localparam logic [15:0] REG_SNAP_PERIOD = 16'h0048;
  localparam logic [15:0] REG_SNAP_CTRL = 16'h004C;
  localparam logic [15:0] REG_SNAP_DROPS = 16'h0050;
  localparam logic [15:0] REG_FE_BASE = 16'h0100;  // L1 at +0x00, L2 at +0x40
  localparam logic [15:0] REG_ACQ_BASE = 16'h0200;
  localparam logic [15:0] REG_RING_BASE = 16'h0300;  // 0x20 per ring
  localparam logic [15:0] REG_LOOP_BASE = 16'h0400;
  localparam logic [15:0] REG_VERIFY_BASE = 16'h0500;
  localparam logic [15:0] REG_CHAN_BASE = 16'h1000;  // 0x80 per channel
  localparam logic [31:0] BLOCK_ID = 32'h4D4C_5331;

endpackage

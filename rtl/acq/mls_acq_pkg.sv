// Sequencer states and buffer indices of the acquisition engine.
package mls_acq_pkg;

  // CAPTURE
  typedef enum logic [1:0] {
    CAP_IDLE  = 2'd0,
    CAP_ARMED = 2'd1,
    CAP_RUN   = 2'd2,
    CAP_DRAIN = 2'd3
  } cap_state_e;

  // REPLICA
  typedef enum logic [2:0] {
    REP_IDLE  = 3'd0,
    REP_WAIT  = 3'd1,
    REP_JUMP  = 3'd2,
    REP_SETUP = 3'd3,
    REP_RUN   = 3'd4
  } rep_state_e;

  // FFT SEQUENCER
  typedef logic [1:0] fft_buf_t;  // one of the four buffers
  typedef logic [1:0] fft_bank_t;  // one of the four banks of a buffer

  typedef enum logic [2:0] {
    SEQ_IDLE  = 3'd0,
    SEQ_LOAD  = 3'd1,
    SEQ_SETUP = 3'd2,
    SEQ_START = 3'd3,
    SEQ_RUN   = 3'd4,
    SEQ_DRAIN = 3'd5
  } fft_state_e;

  typedef enum logic [1:0] {
    PH_REPLICA = 2'd0,
    PH_CAPTURE = 2'd1,
    PH_BIN     = 2'd2
  } fft_phase_e;

  // PEAK RATIO TESTS
  typedef enum logic [2:0] {
    RT_IDLE    = 3'd0,
    RT_PRODUCT = 3'd1,
    RT_SUM     = 3'd2,
    RT_SHIFT   = 3'd3,
    RT_COMPARE = 3'd4
  } ratio_state_e;

endpackage

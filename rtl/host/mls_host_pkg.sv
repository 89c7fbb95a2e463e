// Sequencer states and table entries of the host interfaces.
package mls_host_pkg;
  import mls_pkg::*;
  import mls_axi_pkg::*;

  // CODE LOADER
  typedef enum logic [2:0] {
    LD_IDLE,
    LD_CHECK,
    LD_RUN,
    LD_EVENT,
    LD_SETTLE
  } load_state_e;

  typedef struct packed {
    code_addr_t addr;
    logic       lane;
    code_word_t data;
    logic       corrupt;
  } cw_entry_t;

  // RING REGISTERS
  typedef struct packed {
    logic [ADDR_W-1:0] base;
    logic [4:0]        log2_size;
    logic              enable;
    logic [31:0]       rd_index;
    logic [31:0]       wr_index;
    logic [31:0]       issue_index;
    logic [31:0]       drops;
    logic              stopped;
    logic              busy;
  } ring_view_t;

  // REGISTER DECODE
  typedef enum logic [1:0] {
    TARGET_LOCAL,
    TARGET_CHAN,
    TARGET_UNIT
  } target_e;

  // CHANNEL COMMAND SEQUENCER
  typedef enum logic [2:0] {
    CHAN_SEQ_IDLE,
    CHAN_SEQ_START_READ,
    CHAN_SEQ_START_MERGE,
    CHAN_SEQ_CMD_READ,
    CHAN_SEQ_CMD_WAIT,
    CHAN_SEQ_CMD_ISSUE
  } chan_seq_e;

endpackage

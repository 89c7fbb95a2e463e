// Last lane stage: accumulation, integration flags, state write-back and the dump FIFO.
module mls_lane_writeback
  import mls_pkg::*;
  import mls_lane_pkg::*;
#(
    parameter int unsigned LANE = 0,
    parameter int unsigned SLOTS_USED = 16,
    parameter int unsigned ACC_WIDTH = 28
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_valid,
    input  logic         [     SLOT_W-1:0] i_slot,
    input  stime_t                         i_time,
    input  slot_state_t                    i_state,
    input  chan_status_t                   i_status,
    input  logic                           i_dump,
    input  replica_t     [       ARMS-1:0] i_replica,
    input  logic signed  [     WIPE_W-1:0] i_wipe_i,
    input  logic signed  [     WIPE_W-1:0] i_wipe_q,
    input  logic                           i_parity,
    input  logic                           i_sample_bad,
    input  logic         [SEC_INDEX_W-1:0] i_sec_len,
    input  logic                           i_fetch_valid,
    input  logic                           i_fetch_own,
    input  logic                           i_fetch_sec,
    input  logic         [            1:0] i_fetch_index,
    input  code_addr_t                     i_fetch_addr,
    input  code_word_t                     i_mem_word,
    input  logic                           i_mem_pilot_ok,
    input  logic                           i_mem_data_ok,
    input  logic         [      SLOTS-1:0] i_reload_flag,
    output logic                           o_wb_valid,
    output logic         [     SLOT_W-1:0] o_wb_slot,
    output slot_state_t                    o_wb_state,
    output logic         [     SLOT_W-1:0] o_slot,
    output logic                           o_fill_valid,
    output code_addr_t                     o_fill_addr,
    output logic                           o_read_error,
    output logic                           o_sample_bad,
    output logic                           o_push,
    output logic                           o_dump_bad,
    output logic                           o_dump_valid,
    input  logic                           i_dump_pop,
    output dump_t                          o_dump,
    output logic                           o_boundary_valid,
    output logic         [     SLOT_W-1:0] o_boundary_slot,
    output stime_t                         o_boundary_sample
);

  // STAGE REGISTERS
  logic                           valid_r;
  logic         [     SLOT_W-1:0] slot_r;
  logic         [     SLOT_W-1:0] write_slot_r;  // copy for the state RAM address
  stime_t                         time_r;
  slot_state_t                    state_r;
  chan_status_t                   status_r;
  logic                           dump_r;
  replica_t     [       ARMS-1:0] replica_r;
  logic signed  [     WIPE_W-1:0] wipe_i_r;
  logic signed  [     WIPE_W-1:0] wipe_q_r;
  logic                           parity_r;
  logic                           bad_r;
  logic                           add_r;
  logic                           fetch_valid_r;
  logic                           fill_r;
  logic                           fill_sec_r;
  logic         [            1:0] fill_index_r;
  code_addr_t                     fetch_addr_r;
  logic         [SEC_INDEX_W-1:0] sec_len_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r       <= 1'b0;
      fetch_valid_r <= 1'b0;
      fill_r        <= 1'b0;
    end else begin
      valid_r       <= i_valid;
      fetch_valid_r <= i_fetch_valid;
      fill_r        <= i_fetch_valid && i_fetch_own;
    end
  end

  always_ff @(posedge i_clk) begin
    slot_r       <= i_slot;
    write_slot_r <= i_slot;
    time_r       <= i_time;
    state_r      <= i_state;
    status_r     <= i_status;
    dump_r       <= i_dump;
    replica_r    <= i_replica;
    wipe_i_r     <= i_wipe_i;
    wipe_q_r     <= i_wipe_q;
    parity_r     <= i_parity;
    bad_r        <= i_sample_bad;
    add_r        <= (i_status.state != ST_IDLE) && !i_sample_bad;
    fill_sec_r   <= i_fetch_sec;
    fill_index_r <= i_fetch_index;
    fetch_addr_r <= i_fetch_addr;
    sec_len_r    <= i_sec_len;
  end

  // CODE WORD OF THIS PASS
  logic read_error;

  assign read_error   = valid_r && fetch_valid_r && !(i_mem_pilot_ok && i_mem_data_ok);
  assign o_fill_valid = fetch_valid_r && !fill_r;
  assign o_fill_addr  = fetch_addr_r;

  // ACCUMULATE
  logic                                    active;
  logic [       ACCS-1:0][ACC_STORE_W-1:0] acc;
  logic                                    saturated;
  logic [            5:0]                  sec_position;
  logic [SEC_INDEX_W-1:0]                  sec_index;

  assign active = status_r.state != ST_IDLE;

  mls_lane_acc #(
      .ACC_WIDTH(ACC_WIDTH)
  ) u_acc (
      .i_acc      (state_r.acc),
      .i_replica  (replica_r),
      .i_wipe_i   (wipe_i_r),
      .i_wipe_q   (wipe_q_r),
      .i_enable   (add_r),
      .o_acc      (acc),
      .o_saturated(saturated)
  );

  // secondary entry k holds index + k - 1
  always_comb begin
    case (fill_index_r)
      2'(WIN_PREV): sec_index = sec_prev(state_r.phase.sec_index, sec_len_r);
      2'(WIN_NEXT): sec_index = sec_next(state_r.phase.sec_index, sec_len_r);
      default: sec_index = state_r.phase.sec_index;
    endcase
  end

  assign sec_position = sec_index[5:0];

  // INTEGRATION FLAGS
  // The reload flag takes the request as it stood before this sample's own read, whose error
  // shows as parity.
  logic int_bad;
  logic int_parity;
  logic int_reload;
  logic int_saturated;
  logic dump_bad;

  assign int_bad = state_r.bad || (active && bad_r);
  assign int_parity = state_r.parity || (active && parity_r) || read_error;
  assign int_reload = state_r.reload || (active && i_reload_flag[slot_r]);
  assign int_saturated = state_r.saturated || (active && saturated);
  assign dump_bad = int_bad || int_parity || int_reload;

  // WRITE-BACK WORD
  always_comb begin
    o_wb_state = state_r;
    o_wb_state.acc = acc;
    o_wb_state.bad = int_bad;
    o_wb_state.parity = int_parity;
    o_wb_state.reload = int_reload;
    o_wb_state.saturated = int_saturated;
    if (dump_r) begin
      o_wb_state.acc = '0;
      o_wb_state.bad = 1'b0;
      o_wb_state.parity = 1'b0;
      o_wb_state.reload = 1'b0;
      o_wb_state.saturated = 1'b0;
    end
    if (fill_r && !fill_sec_r) begin
      o_wb_state.words[fill_index_r] = '{
          valid: 1'b1,
          pilot_ok: i_mem_pilot_ok,
          data_ok: i_mem_data_ok,
          word: i_mem_word
      };
    end
    if (fill_r && fill_sec_r) begin
      o_wb_state.sec[fill_index_r] = '{
          valid: 1'b1,
          ok: sec_ok(i_mem_pilot_ok, i_mem_data_ok, sec_position[5]),
          value: sec_value(i_mem_word, sec_position)
      };
    end
  end

  assign o_wb_valid   = valid_r;
  assign o_wb_slot    = write_slot_r;
  assign o_slot       = slot_r;
  assign o_read_error = read_error;
  assign o_sample_bad = valid_r && active && bad_r;
  assign o_dump_bad   = dump_bad;

  // DUMP FIFO
  dump_t fifo_in;
  logic  fifo_push;
  logic  fifo_full;

  always_comb begin
    fifo_in.channel   = chan_t'(LANE * SLOTS_USED) + chan_t'(slot_r);
    fifo_in.sample    = time_r;
    fifo_in.fe_fault  = int_bad;
    fifo_in.parity    = int_parity;
    fifo_in.reload    = int_reload;
    fifo_in.saturated = int_saturated;
    fifo_in.phase     = state_r.phase;
    fifo_in.status    = status_r;
    for (int k = 0; k < int'(ACCS); k++) begin
      fifo_in.acc[k] = acc[k];
    end
  end

  assign fifo_push = valid_r && dump_r;
  assign o_push    = fifo_push;

  mls_lane_fifo u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (fifo_push),
      .i_dump (fifo_in),
      .o_valid(o_dump_valid),
      .i_pop  (i_dump_pop),
      .o_dump (o_dump),
      .o_full (fifo_full)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_boundary_valid <= 1'b0;
    end else begin
      o_boundary_valid <= fifo_push;
    end
  end

  always_ff @(posedge i_clk) begin
    o_boundary_slot   <= slot_r;
    o_boundary_sample <= time_r;
  end

  logic unused_bits;
  assign unused_bits = ^{sec_index[SEC_INDEX_W-1:6]};

  // ASSERTIONS
`ifndef SYNTHESIS
  // All slots dumping in one frame fit without a pop, and the loop engine drains them long before
  // the slots dump again.
  property p_dump_fifo_room;
    @(posedge i_clk) disable iff (!i_rst_n) fifo_push |-> !fifo_full;
  endproperty
  a_dump_fifo_room :
  assert property (p_dump_fifo_room);

  // A bad sample reaches its dump as a front-end fault, whatever the code flags.
  property p_bad_sample_kept;
    @(posedge i_clk) disable iff (!i_rst_n)
      valid_r && active && bad_r |-> (dump_r ? fifo_in.fe_fault : o_wb_state.bad);
  endproperty
  a_bad_sample_kept :
  assert property (p_bad_sample_kept);
`endif

endmodule

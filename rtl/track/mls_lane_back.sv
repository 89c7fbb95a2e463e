// Back stages of a lane's slot pipeline: replica, carrier wipe, accumulation and write-back.
module mls_lane_back
  import mls_pkg::*;
  import mls_lane_pkg::*;
#(
    parameter int unsigned LANE = 0,
    parameter int unsigned SLOTS_USED = 16,
    parameter int unsigned ACC_WIDTH = 28
) (
    input logic                i_clk,
    input logic                i_rst_n,
    input chan_cfg_t           i_chan_cfg  [SLOTS],
    input logic         [32:0] i_tmboc_mask,
    input sample_pair_t        i_sample,

    // STAGE 2 RESULTS
    input logic                                i_valid,
    input logic                                i_read,          // a code word is read for the slot
    input logic         [    SLOT_W-1:0]       i_slot,
    input stime_t                              i_time,
    input slot_state_t                         i_state,
    input logic                                i_carr_carry,
    input chan_status_t                        i_status,
    input logic                                i_dump,
    input logic         [           4:0]       i_carr_index,
    input logic         [PILOT_ARMS-1:0][31:0] i_arm_frac,
    input logic         [PILOT_ARMS-1:0][ 5:0] i_arm_mod33,
    input logic         [      ARMS-1:0]       i_code_nonzero,
    input logic         [      ARMS-1:0]       i_code_bit,
    input logic         [      ARMS-1:0]       i_code_ok,
    input logic                                i_sec_bit,
    input logic                                i_sec_ok,
    input code_addr_t                          i_fetch_addr,
    input logic                                i_fetch_own,
    input logic                                i_fetch_sec,
    input logic         [           1:0]       i_fetch_index,

    // CODE MEMORY
    output logic                   o_fetch_valid,
    output code_addr_t             o_fetch_addr,
    input  code_word_t             i_mem_word,
    input  logic                   i_mem_pilot_ok,
    input  logic                   i_mem_data_ok,
    input  logic       [SLOTS-1:0] i_reload_flag,

    // WRITE-BACK AND DUMPS
    output logic                     o_wb_valid,
    output logic        [SLOT_W-1:0] o_wb_slot,
    output slot_state_t              o_wb_state,
    output logic        [SLOT_W-1:0] o_slot,
    output logic                     o_fill_valid,
    output code_addr_t               o_fill_addr,
    output logic                     o_read_error,
    output logic                     o_sample_bad,
    output logic                     o_push,
    output logic                     o_dump_bad,
    output logic                     o_dump_valid,
    input  logic                     i_dump_pop,
    output dump_t                    o_dump,
    output logic                     o_boundary_valid,
    output logic        [SLOT_W-1:0] o_boundary_slot,
    output stime_t                   o_boundary_sample
);

  // STAGE 3: REPLICA AND CARRIER WIPE
  logic                                s3_valid_r;
  logic         [    SLOT_W-1:0]       s3_slot_r;
  stime_t                              s3_time_r;
  slot_state_t                         s3_state_r;
  logic                                s3_carr_carry_r;
  chan_status_t                        s3_status_r;
  logic                                s3_dump_r;
  logic         [           4:0]       s3_carr_index_r;
  logic         [PILOT_ARMS-1:0][31:0] s3_arm_frac_r;
  logic         [PILOT_ARMS-1:0][ 5:0] s3_arm_mod33_r;
  logic         [      ARMS-1:0]       s3_code_nonzero_r;
  logic         [      ARMS-1:0]       s3_code_bit_r;
  logic         [      ARMS-1:0]       s3_code_ok_r;
  logic                                s3_sec_bit_r;
  logic                                s3_sec_ok_r;
  logic                                s3_fetch_valid_r;
  logic                                s3_fetch_own_r;
  logic                                s3_fetch_sec_r;
  logic         [           1:0]       s3_fetch_index_r;
  code_addr_t                          s3_fetch_addr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r       <= 1'b0;
      s3_fetch_valid_r <= 1'b0;
    end else begin
      s3_valid_r       <= i_valid;
      s3_fetch_valid_r <= i_read;
    end
  end

  always_ff @(posedge i_clk) begin
    s3_slot_r         <= i_slot;
    s3_time_r         <= i_time;
    s3_state_r        <= i_state;
    s3_carr_carry_r   <= i_carr_carry;
    s3_status_r       <= i_status;
    s3_dump_r         <= i_dump;
    s3_carr_index_r   <= i_carr_index;
    s3_arm_frac_r     <= i_arm_frac;
    s3_arm_mod33_r    <= i_arm_mod33;
    s3_code_nonzero_r <= i_code_nonzero;
    s3_code_bit_r     <= i_code_bit;
    s3_code_ok_r      <= i_code_ok;
    s3_sec_bit_r      <= i_sec_bit;
    s3_sec_ok_r       <= i_sec_ok;
    s3_fetch_addr_r   <= i_fetch_addr;
    s3_fetch_own_r    <= i_fetch_own;
    s3_fetch_sec_r    <= i_fetch_sec;
    s3_fetch_index_r  <= i_fetch_index;
  end

  // CARRIER CYCLE COUNT
  slot_state_t s3_advanced;

  always_comb begin
    s3_advanced = s3_state_r;
    s3_advanced.phase.carr_cycles = s3_state_r.phase.carr_cycles
                                  + {32{s3_state_r.phase.carr_rate[31]}}
                                  + 32'(s3_carr_carry_r);
  end

  chan_cfg_t                 s3_cfg;
  band_sample_t              s3_sample;
  replica_t     [  ARMS-1:0] s3_replica;
  logic signed  [WIPE_W-1:0] s3_wipe_i;
  logic signed  [WIPE_W-1:0] s3_wipe_q;
  logic                      s3_parity;

  assign s3_cfg    = i_chan_cfg[s3_slot_r];
  assign s3_sample = (s3_cfg.band == BAND_L1) ? i_sample.l1 : i_sample.l2;

  mls_lane_arms u_arms (
      .i_arm_frac    (s3_arm_frac_r),
      .i_arm_mod33   (s3_arm_mod33_r),
      .i_code_nonzero(s3_code_nonzero_r),
      .i_code_bit    (s3_code_bit_r),
      .i_code_ok     (s3_code_ok_r),
      .i_sec_bit     (s3_sec_bit_r),
      .i_sec_ok      (s3_sec_ok_r),
      .i_status      (s3_status_r),
      .i_cfg         (s3_cfg),
      .i_tmboc_mask  (i_tmboc_mask),
      .i_carr_index  (s3_carr_index_r),
      .i_sample      (s3_sample),
      .o_replica     (s3_replica),
      .o_wipe_i      (s3_wipe_i),
      .o_wipe_q      (s3_wipe_q),
      .o_parity      (s3_parity)
  );

  // STAGE 4: ACCUMULATE, DUMP AND WRITE BACK
  mls_lane_writeback #(
      .LANE      (LANE),
      .SLOTS_USED(SLOTS_USED),
      .ACC_WIDTH (ACC_WIDTH)
  ) u_writeback (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_valid          (s3_valid_r),
      .i_slot           (s3_slot_r),
      .i_time           (s3_time_r),
      .i_state          (s3_advanced),
      .i_status         (s3_status_r),
      .i_dump           (s3_dump_r),
      .i_replica        (s3_replica),
      .i_wipe_i         (s3_wipe_i),
      .i_wipe_q         (s3_wipe_q),
      .i_parity         (s3_parity),
      .i_sample_bad     (s3_sample.bad),
      .i_sec_len        (s3_cfg.sec_len),
      .i_fetch_valid    (s3_fetch_valid_r),
      .i_fetch_own      (s3_fetch_own_r),
      .i_fetch_sec      (s3_fetch_sec_r),
      .i_fetch_index    (s3_fetch_index_r),
      .i_fetch_addr     (s3_fetch_addr_r),
      .i_mem_word       (i_mem_word),
      .i_mem_pilot_ok   (i_mem_pilot_ok),
      .i_mem_data_ok    (i_mem_data_ok),
      .i_reload_flag    (i_reload_flag),
      .o_wb_valid       (o_wb_valid),
      .o_wb_slot        (o_wb_slot),
      .o_wb_state       (o_wb_state),
      .o_slot           (o_slot),
      .o_fill_valid     (o_fill_valid),
      .o_fill_addr      (o_fill_addr),
      .o_read_error     (o_read_error),
      .o_sample_bad     (o_sample_bad),
      .o_push           (o_push),
      .o_dump_bad       (o_dump_bad),
      .o_dump_valid     (o_dump_valid),
      .i_dump_pop       (i_dump_pop),
      .o_dump           (o_dump),
      .o_boundary_valid (o_boundary_valid),
      .o_boundary_slot  (o_boundary_slot),
      .o_boundary_sample(o_boundary_sample)
  );

  assign o_fetch_valid = s3_fetch_valid_r;
  assign o_fetch_addr  = s3_fetch_addr_r;

endmodule

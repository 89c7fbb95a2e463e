// Ring indices, record staging, issue order, drops and write responses of the three rings.
module mls_dma_rings
  import mls_pkg::*;
  import mls_axi_pkg::*;
#(
    parameter int unsigned RINGS = 3,
    parameter int unsigned STAGE_DEPTH = 8,
    localparam int unsigned STAGE_SLOT_W = $clog2(STAGE_DEPTH),
    localparam int unsigned REQ_SLOT_W = STAGE_SLOT_W + 1  // top bit picks the event wait stage
) (
    input logic i_clk,
    input logic i_rst_n,

    // RING SETTINGS
    input logic [ADDR_W-1:0] i_base    [RINGS],
    input logic [      31:0] i_mask    [RINGS],  // size minus one
    input logic              i_enable  [RINGS],
    input logic [      31:0] i_rd_index[RINGS],
    input logic              i_restart [RINGS],

    // RING STATUS
    output logic [31:0] o_wr_index   [RINGS],
    output logic [31:0] o_issue_index[RINGS],
    output logic [31:0] o_drops      [RINGS],
    output logic        o_stopped    [RINGS],
    output logic        o_busy       [RINGS],

    // RECORD SOURCES
    input  logic        i_meas_valid,
    output logic        o_meas_ready,
    input  meas_rec_t   i_meas,
    input  logic        i_corr_valid,
    output logic        o_corr_ready,
    input  corr_rec_t   i_corr,
    input  logic        i_acq_valid,
    output logic        o_acq_ready,
    input  acq_result_t i_acq,
    input  logic        i_loop_ev_valid,
    output logic        o_loop_ev_ready,
    input  event_t      i_loop_ev,
    input  logic        i_ver_ev_valid,
    output logic        o_ver_ev_ready,
    input  event_t      i_ver_ev,
    input  logic        i_tb_ev_valid,
    output logic        o_tb_ev_ready,
    input  event_t      i_tb_ev,
    input  logic        i_load_ev_valid,
    output logic        o_load_ev_ready,
    input  event_t      i_load_ev,

    // WRITE ENGINE
    output logic                  o_req_valid,
    input  logic                  i_req_ready,
    output logic [           1:0] o_req_ring,
    output logic [    ADDR_W-1:0] o_req_addr,
    output logic [REQ_SLOT_W-1:0] o_req_slot,
    output logic [           3:0] o_req_len,
    input  logic [     RINGS-1:0] i_rd_en,
    input  logic [REQ_SLOT_W-1:0] i_rd_slot,
    input  logic [           1:0] i_rd_word,
    output logic [         255:0] o_rd_data  [RINGS],
    input  logic                  i_w_done,
    input  logic [           1:0] i_w_ring,
    input  logic [REQ_SLOT_W-1:0] i_w_slot,
    input  logic                  i_b_valid,
    input  logic [           1:0] i_b_ring,
    input  logic                  i_b_ok,

    // FLAGS
    output logic [4:0] o_irq_flags,     // IRQ_STATUS bits 4:0
    output logic       o_err_record,
    output logic       o_err_parity,
    output logic       o_err_load_late
);

  localparam int unsigned MEAS = 0;
  localparam int unsigned CORR = 1;
  localparam int unsigned EVENT = 2;
  localparam int unsigned MEAS_SHIFT = 6;  // 64-byte records
  localparam int unsigned WIDE_SHIFT = 7;  // 128-byte records
  localparam int unsigned OUT_W = $clog2(MAX_WRITES + 1);
  localparam int unsigned COUNT_W = STAGE_SLOT_W + 1;

  // STAGES
  logic stage_push[RINGS];
  logic stage_ready[RINGS];
  logic head_valid[RINGS];
  logic [STAGE_SLOT_W-1:0] head_slot[RINGS];
  logic head_alone[RINGS];
  logic head_pop[RINGS];
  logic stage_free[RINGS];
  logic drop_next_valid;
  logic [COUNT_W-1:0] drop_unpopped;
  logic [255:0] drop_rd_data;
  logic meas_next_valid;
  logic corr_next_valid;
  logic [STAGE_SLOT_W-1:0] unused_tail[3];
  logic [COUNT_W-1:0] unused_unpopped[3];

  // EVENT WAIT STAGE
  logic wait_push;
  logic wait_ready;
  logic [3:0][255:0] wait_rec;
  logic [2:0] wait_used;
  logic [STAGE_SLOT_W-1:0] wait_tail_slot;
  logic wait_head_valid;
  logic [STAGE_SLOT_W-1:0] wait_head_slot;
  logic wait_head_alone;
  logic wait_next_valid;
  logic wait_pop;
  logic wait_free;
  logic wait_drop;
  logic [255:0] wait_rd_data;
  logic wait_read_r;  // last event-ring read was from the wait stage

  // EVENT PATH
  logic [3:0][255:0] event_rec;
  logic loop_drop;
  logic corr_drop;
  logic [COUNT_W-1:0] ahead_r[STAGE_DEPTH];  // drop-stage records taken before each wait record
  logic [COUNT_W-1:0] ahead_nxt;
  logic drop_pop;
  logic wait_first;
  logic [REQ_SLOT_W-1:0] event_slot;

  // RING STATE
  logic [31:0] issue_r[RINGS];
  logic [31:0] wr_r[RINGS];
  logic [31:0] drops_r[RINGS];
  logic stopped_r[RINGS];
  logic [OUT_W-1:0] outstanding_r[RINGS];
  logic room_r[RINGS];
  logic [ADDR_W-1:0] slot_addr_r[RINGS];
  logic [RINGS-1:0] stale_r;  // issue index moved last cycle, room and address lag
  logic [RINGS-1:0] issue_moves;
  logic [RINGS-1:0] can_issue;
  logic [RINGS-1:0] drop_head;
  logic [RINGS-1:0] grant;
  logic [1:0] last_grant_r;
  logic [RINGS-1:0] b_ok;
  logic [RINGS-1:0] b_error;

  // MEASUREMENT STAGE
  mls_dma_stage #(
      .REC_WORDS(2),
      .DEPTH    (STAGE_DEPTH)
  ) u_meas_stage (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push      (stage_push[MEAS]),
      .i_rec       (i_meas),
      .i_used      (2'd2),
      .o_ready     (stage_ready[MEAS]),
      .o_head_valid(head_valid[MEAS]),
      .o_head_slot (head_slot[MEAS]),
      .o_head_alone(head_alone[MEAS]),
      .o_next_valid(meas_next_valid),
      .o_tail_slot (unused_tail[0]),
      .o_unpopped  (unused_unpopped[0]),
      .i_head_pop  (head_pop[MEAS]),
      .i_free      (stage_free[MEAS]),
      .i_rd_en     (i_rd_en[MEAS]),
      .i_rd_slot   (i_rd_slot[STAGE_SLOT_W-1:0]),
      .i_rd_word   (i_rd_word[0]),
      .o_rd_data   (o_rd_data[MEAS])
  );

  assign stage_push[MEAS] = i_meas_valid && stage_ready[MEAS];
  assign o_meas_ready     = stage_ready[MEAS];

  // CORRELATOR STAGE
  mls_dma_stage #(
      .REC_WORDS(4),
      .DEPTH    (STAGE_DEPTH)
  ) u_corr_stage (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push      (stage_push[CORR]),
      .i_rec       (i_corr),
      .i_used      (3'd4),
      .o_ready     (stage_ready[CORR]),
      .o_head_valid(head_valid[CORR]),
      .o_head_slot (head_slot[CORR]),
      .o_head_alone(head_alone[CORR]),
      .o_next_valid(corr_next_valid),
      .o_tail_slot (unused_tail[1]),
      .o_unpopped  (unused_unpopped[1]),
      .i_head_pop  (head_pop[CORR]),
      .i_free      (stage_free[CORR]),
      .i_rd_en     (i_rd_en[CORR]),
      .i_rd_slot   (i_rd_slot[STAGE_SLOT_W-1:0]),
      .i_rd_word   (i_rd_word),
      .o_rd_data   (o_rd_data[CORR])
  );

  assign stage_push[CORR] = i_corr_valid && stage_ready[CORR];
  assign o_corr_ready     = stage_ready[CORR];
  assign corr_drop        = i_corr_valid && !stage_ready[CORR];

  // EVENT STAGES
  // The loop engine, code loads and the time base share the drop stage. Verification and the
  // peak search use the wait stage, whose head stays while its running ring has no room.
  mls_dma_events u_events (
      .i_loop_valid(i_loop_ev_valid),
      .o_loop_ready(o_loop_ev_ready),
      .i_loop      (i_loop_ev),
      .i_load_valid(i_load_ev_valid),
      .o_load_ready(o_load_ev_ready),
      .i_load      (i_load_ev),
      .i_tb_valid  (i_tb_ev_valid),
      .o_tb_ready  (o_tb_ev_ready),
      .i_tb        (i_tb_ev),
      .i_ver_valid (i_ver_ev_valid),
      .o_ver_ready (o_ver_ev_ready),
      .i_ver       (i_ver_ev),
      .i_acq_valid (i_acq_valid),
      .o_acq_ready (o_acq_ready),
      .i_acq       (i_acq),
      .i_drop_ready(stage_ready[EVENT]),
      .o_drop_push (stage_push[EVENT]),
      .o_drop_rec  (event_rec),
      .i_wait_ready(wait_ready),
      .o_wait_push (wait_push),
      .o_wait_rec  (wait_rec),
      .o_wait_used (wait_used),
      .o_loop_drop (loop_drop),
      .o_parity    (o_err_parity),
      .o_load_late (o_err_load_late)
  );

  mls_dma_stage #(
      .REC_WORDS(4),
      .DEPTH    (STAGE_DEPTH)
  ) u_event_stage (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push      (stage_push[EVENT]),
      .i_rec       (event_rec),
      .i_used      (3'd1),
      .o_ready     (stage_ready[EVENT]),
      .o_head_valid(head_valid[EVENT]),
      .o_head_slot (head_slot[EVENT]),
      .o_head_alone(head_alone[EVENT]),
      .o_next_valid(drop_next_valid),
      .o_tail_slot (unused_tail[2]),
      .o_unpopped  (drop_unpopped),
      .i_head_pop  (head_pop[EVENT]),
      .i_free      (stage_free[EVENT]),
      .i_rd_en     (i_rd_en[EVENT] && !i_rd_slot[STAGE_SLOT_W]),
      .i_rd_slot   (i_rd_slot[STAGE_SLOT_W-1:0]),
      .i_rd_word   (i_rd_word),
      .o_rd_data   (drop_rd_data)
  );

  mls_dma_stage #(
      .REC_WORDS(4),
      .DEPTH    (STAGE_DEPTH)
  ) u_wait_stage (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push      (wait_push),
      .i_rec       (wait_rec),
      .i_used      (wait_used),
      .o_ready     (wait_ready),
      .o_head_valid(wait_head_valid),
      .o_head_slot (wait_head_slot),
      .o_head_alone(wait_head_alone),
      .o_next_valid(wait_next_valid),
      .o_tail_slot (wait_tail_slot),
      .o_unpopped  (unused_unpopped[2]),
      .i_head_pop  (wait_pop),
      .i_free      (wait_free),
      .i_rd_en     (i_rd_en[EVENT] && i_rd_slot[STAGE_SLOT_W]),
      .i_rd_slot   (i_rd_slot[STAGE_SLOT_W-1:0]),
      .i_rd_word   (i_rd_word),
      .o_rd_data   (wait_rd_data)
  );

  always_ff @(posedge i_clk) begin
    if (i_rd_en[EVENT]) begin
      wait_read_r <= i_rd_slot[STAGE_SLOT_W];
    end
  end

  assign o_rd_data[EVENT] = wait_read_r ? wait_rd_data : drop_rd_data;

  // ENTRY ORDER
  // Each wait record counts the drop-stage records taken before it, a record taken by both
  // stages in one cycle included, and the count falls with every drop-stage pop. A wait record
  // goes first once its count is zero, so issued records keep the order in which they were taken.
  assign drop_pop = head_pop[EVENT];
  assign ahead_nxt = drop_unpopped + COUNT_W'(stage_push[EVENT]) - COUNT_W'(drop_pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < STAGE_DEPTH; s++) begin
        ahead_r[s] <= '0;
      end
    end else begin
      for (int s = 0; s < STAGE_DEPTH; s++) begin
        if (wait_push && (32'(wait_tail_slot) == s)) begin
          ahead_r[s] <= ahead_nxt;
        end else if (drop_pop && (ahead_r[s] != '0)) begin
          ahead_r[s] <= ahead_r[s] - 1'b1;
        end
      end
    end
  end

  assign wait_first = wait_next_valid && (ahead_r[wait_head_slot] == '0);
  assign event_slot = wait_first ? {1'b1, wait_head_slot} : {1'b0, head_slot[EVENT]};

  // ROOM AND SLOT ADDRESS
  // Both are registered off the critical path, so a ring waits one cycle after its issue
  // index moves before it decides again.
  always_ff @(posedge i_clk) begin
    for (int r = 0; r < RINGS; r++) begin
      room_r[r] <= ((issue_r[r] - i_rd_index[r]) <= i_mask[r]);
      if (r == MEAS) begin
        slot_addr_r[r] <= i_base[r] + (ADDR_W'(issue_r[r] & i_mask[r]) << MEAS_SHIFT);
      end else begin
        slot_addr_r[r] <= i_base[r] + (ADDR_W'(issue_r[r] & i_mask[r]) << WIDE_SHIFT);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stale_r <= '1;
    end else begin
      stale_r <= issue_moves;
    end
  end

  // ISSUE OR DROP AT THE HEAD
  // A record that must be dropped waits until the records ahead of it have left the stage,
  // because stage slots are freed in order. The wait stage drops only on a ring that is
  // disabled or stopped.
  always_comb begin
    for (int r = 0; r < RINGS; r++) begin
      logic runs;
      logic ready;
      runs  = i_enable[r] && !stopped_r[r];
      ready = head_valid[r];
      if (r == EVENT) begin
        ready = wait_first ? wait_head_valid : head_valid[r];
      end
      can_issue[r]   = ready && !stale_r[r] && runs && room_r[r];
      drop_head[r]   = head_valid[r] && !stale_r[r] && !(runs && room_r[r]) && head_alone[r];
      issue_moves[r] = (grant[r] && i_req_ready) || i_restart[r] || b_error[r];
    end
  end

  assign wait_drop = wait_head_valid && !stale_r[EVENT] && wait_head_alone &&
                     !(i_enable[EVENT] && !stopped_r[EVENT]);

  // ROUND ROBIN
  // Each value of the last grant gets its own constant search order, so no ring is picked by a
  // computed index.
  function automatic int unsigned ring_after(int unsigned last, int unsigned step);
    return (last + step >= RINGS) ? last + step - RINGS : last + step;
  endfunction

  always_comb begin
    grant = '0;
    for (int unsigned last = 0; last < RINGS; last++) begin
      if (32'(last_grant_r) == last) begin
        for (int unsigned step = 1; step <= RINGS; step++) begin
          if (can_issue[ring_after(last, step)] && (grant == '0)) begin
            grant[ring_after(last, step)] = 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    o_req_valid = (grant != '0);
    o_req_ring  = '0;
    o_req_addr  = '0;
    o_req_slot  = '0;
    o_req_len   = '0;
    for (int r = 0; r < RINGS; r++) begin
      if (grant[r]) begin
        o_req_ring = 2'(r);
        o_req_slot = (r == EVENT) ? event_slot : {1'b0, head_slot[r]};
        o_req_addr = slot_addr_r[r];
        o_req_len  = (r == MEAS) ? 4'(MEAS_BEATS - 1) : 4'(CORR_BEATS - 1);
      end
    end
  end

  always_comb begin
    for (int r = 0; r < RINGS; r++) begin
      logic pop;
      logic done;
      pop  = grant[r] && i_req_ready;
      done = i_w_done && (32'(i_w_ring) == r);
      if (r == EVENT) begin
        pop  = pop && !wait_first;
        done = done && !i_w_slot[STAGE_SLOT_W];
      end
      head_pop[r]   = pop || drop_head[r];
      stage_free[r] = done || drop_head[r];
      b_ok[r]       = i_b_valid && (32'(i_b_ring) == r) && i_b_ok && !stopped_r[r];
      b_error[r]    = i_b_valid && (32'(i_b_ring) == r) && !i_b_ok && !stopped_r[r];
    end
  end

  assign wait_pop  = (grant[EVENT] && i_req_ready && wait_first) || wait_drop;
  assign wait_free = (i_w_done && (32'(i_w_ring) == EVENT) && i_w_slot[STAGE_SLOT_W]) || wait_drop;

  // RING STATE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_grant_r <= 2'(RINGS - 1);
      for (int r = 0; r < RINGS; r++) begin
        issue_r[r]       <= '0;
        wr_r[r]          <= '0;
        drops_r[r]       <= '0;
        stopped_r[r]     <= 1'b0;
        outstanding_r[r] <= '0;
      end
    end else begin
      if (o_req_valid && i_req_ready) begin
        last_grant_r <= o_req_ring;
      end
      for (int r = 0; r < RINGS; r++) begin
        logic accepted;
        logic answered;
        logic [1:0] dropped;
        accepted = grant[r] && i_req_ready;
        answered = i_b_valid && (32'(i_b_ring) == r);
        dropped  = 2'(drop_head[r]) + 2'((r == CORR) && corr_drop) +
                   2'((r == EVENT) && loop_drop) + 2'((r == EVENT) && wait_drop);
        outstanding_r[r] <= outstanding_r[r] + OUT_W'(accepted) - OUT_W'(answered);
        drops_r[r]       <= drops_r[r] + 32'(dropped);
        if (i_restart[r]) begin
          issue_r[r]   <= '0;
          wr_r[r]      <= '0;
          stopped_r[r] <= 1'b0;
        end else if (b_error[r]) begin
          // The failed record is the oldest in flight, so the write index names it.
          issue_r[r]   <= wr_r[r];
          stopped_r[r] <= 1'b1;
        end else begin
          if (accepted) begin
            issue_r[r] <= issue_r[r] + 1'b1;
          end
          if (b_ok[r]) begin
            wr_r[r] <= wr_r[r] + 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    for (int r = 0; r < RINGS; r++) begin
      o_wr_index[r]    = wr_r[r];
      o_issue_index[r] = issue_r[r];
      o_drops[r]       = drops_r[r];
      o_stopped[r]     = stopped_r[r];
      o_busy[r]        = (outstanding_r[r] != '0);
    end
  end

  // FLAGS
  assign o_irq_flags[0] = b_ok[EVENT];
  assign o_irq_flags[1] = b_ok[MEAS];
  assign o_irq_flags[2] = b_ok[CORR];
  assign o_irq_flags[3] = (drop_head != '0) || corr_drop || loop_drop || wait_drop;
  assign o_irq_flags[4] = (b_error != '0);
  assign o_err_record   = (b_error != '0);

  // UNUSED OUTPUTS
  logic unused;
  assign unused = ^{
    meas_next_valid,
    corr_next_valid,
    drop_next_valid,
    unused_tail[0],
    unused_tail[1],
    unused_tail[2],
    unused_unpopped[0],
    unused_unpopped[1],
    unused_unpopped[2]
  };

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar r = 0; r < RINGS; r++) begin : g_check
    a_wr_behind_issue :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (issue_r[r] - wr_r[r]) <= 32'(MAX_WRITES));
    logic [31:0] rd_prev_r;
    always_ff @(posedge i_clk) rd_prev_r <= i_rd_index[r];
    a_room_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      grant[r] |-> (issue_r[r] - rd_prev_r) <= i_mask[r]);
    a_no_stray_response :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_b_valid && (32'(i_b_ring) == r) |-> outstanding_r[r] != '0);
    a_restart_idle :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_restart[r] |-> outstanding_r[r] == '0);
  end
  a_wait_kept_while_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wait_drop |-> !(i_enable[EVENT] && !stopped_r[EVENT]));
  a_ahead_still_staged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wait_next_valid |-> ahead_r[wait_head_slot] <= drop_unpopped);
  a_drop_waits_for_older :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    grant[EVENT] && !wait_first |-> !wait_next_valid || (ahead_r[wait_head_slot] != '0));
  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(grant));
`endif

endmodule

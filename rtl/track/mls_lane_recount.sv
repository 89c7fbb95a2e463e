// Chip index of every slot modulo the dump length in force at the slot's next pass.
module mls_lane_recount
  import mls_pkg::*;
  import mls_lane_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  chan_cfg_t              i_chan_cfg[SLOTS],
    input  logic                   i_valid,
    input  logic      [SLOT_W-1:0] i_slot,
    input  logic      [CHIP_W-1:0] i_chip,             // prompt chip after the advance
    input  logic      [CHIP_W-1:0] i_length,           // dump length of the pass
    output logic                   o_valid,
    output logic                   o_changed,
    output logic      [CHIP_W-1:0] o_dump_pos,
    output logic      [CHIP_W-1:0] o_length,
    output logic      [SLOT_W-1:0] o_slot
);

  // STAGES
  // The result of a pass in stage 2 is due in stage 1 of the slot's next pass, a frame less one
  // cycle later. The register block applies a shadow set two cycles after the lane's boundary
  // pulse, five cycles after stage 2, so the new length is read in that cycle.
  localparam int unsigned LATENCY = FRAME_CYCLES - 1;
  localparam int unsigned SETTLE = 5;
  localparam int unsigned DIVIDE = (CHIP_W + 1) / 2;  // two restoring steps a stage
  localparam int unsigned HOLD = LATENCY - SETTLE - DIVIDE;

  // One restoring step: take away the length times 2^k where it fits.
  function automatic logic [CHIP_W-1:0] reduce(input logic [CHIP_W-1:0] rest,
                                               input logic [CHIP_W-1:0] length, input int k);
    logic [2*CHIP_W-1:0] scaled;
    scaled = (2 * CHIP_W)'(length) << k;
    if (scaled <= (2 * CHIP_W)'(rest)) begin
      return rest - CHIP_W'(scaled);
    end
    return rest;
  endfunction

  // PASS CAPTURE
  logic [SETTLE-1:0]             settle_valid_r;
  logic [SETTLE-1:0][SLOT_W-1:0] settle_slot_r;
  logic [SETTLE-1:0][CHIP_W-1:0] settle_chip_r;
  logic [SETTLE-1:0][CHIP_W-1:0] settle_length_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settle_valid_r <= '0;
    end else begin
      settle_valid_r <= {settle_valid_r[SETTLE-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    settle_slot_r   <= {settle_slot_r[SETTLE-2:0], i_slot};
    settle_chip_r   <= {settle_chip_r[SETTLE-2:0], i_chip};
    settle_length_r <= {settle_length_r[SETTLE-2:0], i_length};
  end

  // NEW LENGTH
  logic              last_valid;
  logic [SLOT_W-1:0] last_slot;
  logic [CHIP_W-1:0] last_chip;
  logic [CHIP_W-1:0] length_next;
  logic              changed;

  assign last_valid  = settle_valid_r[SETTLE-1];
  assign last_slot   = settle_slot_r[SETTLE-1];
  assign last_chip   = settle_chip_r[SETTLE-1];
  assign length_next = i_chan_cfg[last_slot].dump_chips;
  assign changed     = last_valid && (length_next != settle_length_r[SETTLE-1]);

  // REMAINDER
  logic [DIVIDE-1:0]             divide_valid_r;
  logic [DIVIDE-1:0]             divide_changed_r;
  logic [DIVIDE-1:0][SLOT_W-1:0] divide_slot_r;
  logic [DIVIDE-1:0][CHIP_W-1:0] divide_rest_r;
  logic [DIVIDE-1:0][CHIP_W-1:0] divide_length_r;
  logic [DIVIDE-1:0][CHIP_W-1:0] divide_rest;
  logic [DIVIDE-1:0][CHIP_W-1:0] stage_rest;
  logic [DIVIDE-1:0][CHIP_W-1:0] stage_length;

  assign stage_rest   = {divide_rest_r[DIVIDE-2:0], last_chip};
  assign stage_length = {divide_length_r[DIVIDE-2:0], length_next};

  always_comb begin
    logic [CHIP_W-1:0] rest;
    for (int i = 0; i < int'(DIVIDE); i++) begin
      rest = stage_rest[i];
      for (int k = int'(CHIP_W) - 1 - 2 * i; k >= int'(CHIP_W) - 2 - 2 * i; k--) begin
        if (k >= 0) begin
          rest = reduce(rest, stage_length[i], k);
        end
      end
      divide_rest[i] = rest;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      divide_valid_r   <= '0;
      divide_changed_r <= '0;
    end else begin
      divide_valid_r   <= {divide_valid_r[DIVIDE-2:0], last_valid};
      divide_changed_r <= {divide_changed_r[DIVIDE-2:0], changed};
    end
  end

  always_ff @(posedge i_clk) begin
    divide_slot_r   <= {divide_slot_r[DIVIDE-2:0], last_slot};
    divide_length_r <= stage_length;
    divide_rest_r   <= divide_rest;
  end

  // HOLD UNTIL THE NEXT PASS
  logic [HOLD-1:0]             hold_valid_r;
  logic [HOLD-1:0]             hold_changed_r;
  logic [HOLD-1:0][SLOT_W-1:0] hold_slot_r;
  logic [HOLD-1:0][CHIP_W-1:0] hold_rest_r;
  logic [HOLD-1:0][CHIP_W-1:0] hold_length_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_valid_r   <= '0;
      hold_changed_r <= '0;
    end else begin
      hold_valid_r   <= {hold_valid_r[HOLD-2:0], divide_valid_r[DIVIDE-1]};
      hold_changed_r <= {hold_changed_r[HOLD-2:0], divide_changed_r[DIVIDE-1]};
    end
  end

  always_ff @(posedge i_clk) begin
    hold_slot_r   <= {hold_slot_r[HOLD-2:0], divide_slot_r[DIVIDE-1]};
    hold_rest_r   <= {hold_rest_r[HOLD-2:0], divide_rest_r[DIVIDE-1]};
    hold_length_r <= {hold_length_r[HOLD-2:0], divide_length_r[DIVIDE-1]};
  end

  assign o_valid    = hold_valid_r[HOLD-1];
  assign o_changed  = hold_changed_r[HOLD-1];
  assign o_dump_pos = hold_rest_r[HOLD-1];
  assign o_length   = hold_length_r[HOLD-1];
  assign o_slot     = hold_slot_r[HOLD-1];

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert ((SETTLE >= 2) && (DIVIDE >= 2) && (HOLD >= 2))
    else $error("the remainder must be ready by the slot's next pass");
  end

  property p_count_below_length;
    @(posedge i_clk) disable iff (!i_rst_n)
      o_changed && (o_length != '0) |-> (o_dump_pos < o_length);
  endproperty
  a_count_below_length :
  assert property (p_count_below_length);
`endif

endmodule

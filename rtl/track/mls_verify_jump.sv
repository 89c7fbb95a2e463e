// Shares one LFSR jump engine among the correlator groups.
module mls_verify_jump
  import mls_pkg::*;
  import mls_verify_pkg::*;
(
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic [GROUPS-1:0] i_valid,
    input  logic [      31:0] i_taps     [GROUPS],
    input  logic [      31:0] i_init     [GROUPS],
    input  logic [      19:0] i_length   [GROUPS],
    input  logic [      19:0] i_position [GROUPS],
    input  logic [CELL_W-1:0] i_cell     [GROUPS],
    output logic [GROUPS-1:0] o_accept,
    output logic [GROUPS-1:0] o_rsp_valid,
    output logic [      31:0] o_rsp_state,
    output logic [CELL_W-1:0] o_rsp_cell
);

  function automatic logic [GROUP_W-1:0] pick_group(input logic [GROUPS-1:0] request,
                                                    input logic [GROUP_W-1:0] pointer);
    logic [GROUP_W-1:0] choice;
    logic               found;
    logic [GROUP_W-1:0] index;
    choice = pointer;
    found  = 1'b0;
    for (int step = 0; step < GROUPS; step++) begin
      index = pointer + GROUP_W'(step);
      if (!found && request[index]) begin
        choice = index;
        found  = 1'b1;
      end
    end
    return choice;
  endfunction

  // HOLDING REGISTER
  // A request waits here until the engine takes it, so a group that stops
  // never withdraws a request.
  logic                  hold_valid_r;
  logic [          31:0] hold_taps_r;
  logic [          31:0] hold_init_r;
  logic [          19:0] hold_length_r;
  logic [          19:0] hold_position_r;
  logic [JUMP_TAG_W-1:0] hold_tag_r;
  logic [   GROUP_W-1:0] pointer_r;
  logic [   GROUP_W-1:0] pick;
  logic                  take;
  logic                  engine_ready;

  assign pick = pick_group(i_valid, pointer_r);
  assign take = (|i_valid) && (!hold_valid_r || engine_ready);

  always_comb begin
    o_accept = '0;
    if (take) begin
      o_accept[pick] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_valid_r <= 1'b0;
      pointer_r    <= '0;
    end else begin
      if (take) begin
        hold_valid_r <= 1'b1;
        pointer_r    <= pick + 1'b1;
      end else if (engine_ready) begin
        hold_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      hold_taps_r     <= i_taps[pick];
      hold_init_r     <= i_init[pick];
      hold_length_r   <= i_length[pick];
      hold_position_r <= i_position[pick];
      hold_tag_r      <= {pick, i_cell[pick]};
    end
  end

  // ENGINE
  logic                  rsp_valid;
  logic [          19:0] rsp_position;
  logic [JUMP_TAG_W-1:0] rsp_tag;

  mls_lfsr_jump #(
      .TAG_W(JUMP_TAG_W)
  ) u_engine (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_req_valid   (hold_valid_r),
      .o_req_ready   (engine_ready),
      .i_req_taps    (hold_taps_r),
      .i_req_init    (hold_init_r),
      .i_req_length  (hold_length_r),
      .i_req_base    (hold_position_r),
      .i_req_delta   ('0),
      .i_req_tag     (hold_tag_r),
      .o_rsp_valid   (rsp_valid),
      .o_rsp_state   (o_rsp_state),
      .o_rsp_position(rsp_position),
      .o_rsp_tag     (rsp_tag)
  );

  assign o_rsp_cell = rsp_tag[CELL_W-1:0];

  always_comb begin
    o_rsp_valid = '0;
    if (rsp_valid) begin
      o_rsp_valid[rsp_tag[JUMP_TAG_W-1:CELL_W]] = 1'b1;
    end
  end

  logic unused_bits;
  assign unused_bits = ^rsp_position;

`ifndef SYNTHESIS
  property p_position_in_cycle;
    @(posedge i_clk) disable iff (!i_rst_n) hold_valid_r |-> (hold_position_r < hold_length_r);
  endproperty
  a_position_in_cycle :
  assert property (p_position_in_cycle);
`endif

endmodule

// Finds the strongest cell of a dwell and tests it against the energy floor.
module mls_verify_decide
  import mls_pkg::*;
  import mls_verify_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_result_valid,
    input cell_result_t i_result,
    input logic [ENERGY_W-1:0] i_energy,
    input logic [SCALE_W-1:0] i_floor_scale,  // Q4.4 threshold times FLOOR_GAIN
    output logic o_done,
    output logic o_pass,
    output logic [CELL_W-1:0] o_best_index,
    output logic [ACC_W-1:0] o_best_i,
    output logic [ACC_W-1:0] o_best_q,
    output logic [POWER_W-1:0] o_best_power,
    output logic o_best_lean,  // cell above the best is the stronger neighbour
    output logic [CELL_W-1:0] o_tie_index  // highest cell with the best power
);

  localparam int unsigned HALF_W = 14;
  localparam int unsigned FLOOR_W = 64;
  localparam int unsigned ENERGY_HALF_W = ENERGY_W / 2;

  // MAGNITUDES
  // Accumulators saturate symmetrically, so the magnitude fits one bit less.
  function automatic logic [ACC_W-2:0] magnitude(input logic signed [ACC_W-1:0] value);
    return (ACC_W - 1)'(value[ACC_W-1] ? -value : value);
  endfunction

  logic [ACC_W-2:0] mag_i;
  logic [ACC_W-2:0] mag_q;

  assign mag_i = magnitude(i_result.acc_i);
  assign mag_q = magnitude(i_result.acc_q);

  // SQUARE PARTIALS
  logic                part_valid_r;
  logic [  CELL_W-1:0] part_index_r;
  logic [ 2*ACC_W-1:0] part_acc_r;
  logic [2*HALF_W-1:0] i_high_r;
  logic [2*HALF_W-1:0] i_cross_r;
  logic [2*HALF_W-1:0] i_low_r;
  logic [2*HALF_W-1:0] q_high_r;
  logic [2*HALF_W-1:0] q_cross_r;
  logic [2*HALF_W-1:0] q_low_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      part_valid_r <= 1'b0;
    end else begin
      part_valid_r <= i_result_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_result_valid) begin
      part_index_r <= i_result.index;
      part_acc_r   <= {i_result.acc_i, i_result.acc_q};
      i_high_r     <= (2 * HALF_W)'(mag_i[ACC_W-2:HALF_W]) * (2 * HALF_W)'(mag_i[ACC_W-2:HALF_W]);
      i_cross_r    <= (2 * HALF_W)'(mag_i[ACC_W-2:HALF_W]) * (2 * HALF_W)'(mag_i[HALF_W-1:0]);
      i_low_r      <= (2 * HALF_W)'(mag_i[HALF_W-1:0]) * (2 * HALF_W)'(mag_i[HALF_W-1:0]);
      q_high_r     <= (2 * HALF_W)'(mag_q[ACC_W-2:HALF_W]) * (2 * HALF_W)'(mag_q[ACC_W-2:HALF_W]);
      q_cross_r    <= (2 * HALF_W)'(mag_q[ACC_W-2:HALF_W]) * (2 * HALF_W)'(mag_q[HALF_W-1:0]);
      q_low_r      <= (2 * HALF_W)'(mag_q[HALF_W-1:0]) * (2 * HALF_W)'(mag_q[HALF_W-1:0]);
    end
  end

  // POWER
  logic               power_valid_r;
  logic [ CELL_W-1:0] power_index_r;
  logic [2*ACC_W-1:0] power_acc_r;
  logic [POWER_W-1:0] power_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      power_valid_r <= 1'b0;
    end else begin
      power_valid_r <= part_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (part_valid_r) begin
      power_index_r <= part_index_r;
      power_acc_r <= part_acc_r;
      power_r       <= (POWER_W'(i_high_r) << (2 * HALF_W)) + (POWER_W'(i_cross_r) << (HALF_W + 1)) +
                       POWER_W'(i_low_r) + (POWER_W'(q_high_r) << (2 * HALF_W)) +
                       (POWER_W'(q_cross_r) << (HALF_W + 1)) + POWER_W'(q_low_r);
    end
  end

  // BEST CELL
  // Strictly greater replaces, so the lowest index wins a tie. The cells come
  // in order, so the neighbour below the best is the cell before it and the
  // neighbour above is the next cell that does not replace it.
  logic               best_last_r;
  logic [POWER_W-1:0] best_power_r;
  logic [ CELL_W-1:0] best_index_r;
  logic [ CELL_W-1:0] tie_index_r;
  logic [2*ACC_W-1:0] best_acc_r;
  logic [POWER_W-1:0] prev_power_r;
  logic [POWER_W-1:0] below_power_r;
  logic [POWER_W-1:0] above_power_r;
  logic               take;

  assign take = (power_index_r == '0) || (power_r > best_power_r);

  always_ff @(posedge i_clk) begin
    if (power_valid_r) begin
      prev_power_r <= power_r;
      if (take) begin
        below_power_r <= (power_index_r == '0) ? '0 : prev_power_r;
        above_power_r <= '0;
      end else if (power_index_r == best_index_r + 1'b1) begin
        above_power_r <= power_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      best_last_r <= 1'b0;
    end else begin
      best_last_r <= power_valid_r && (power_index_r == CELL_W'(CELLS - 1));
    end
  end

  always_ff @(posedge i_clk) begin
    if (power_valid_r && take) begin
      best_power_r <= power_r;
      best_index_r <= power_index_r;
      best_acc_r   <= power_acc_r;
    end
    if (power_valid_r && (take || (power_r == best_power_r))) begin
      tie_index_r <= power_index_r;
    end
  end

  // FLOOR PRODUCT
  logic                             floor_valid_r;
  logic [ENERGY_HALF_W+SCALE_W-1:0] floor_high_r;
  logic [ENERGY_HALF_W+SCALE_W-1:0] floor_low_r;
  logic [              POWER_W-1:0] floor_best_r;
  logic [               CELL_W-1:0] floor_index_r;
  logic [               CELL_W-1:0] floor_tie_r;
  logic [              2*ACC_W-1:0] floor_acc_r;
  logic                             floor_lean_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      floor_valid_r <= 1'b0;
    end else begin
      floor_valid_r <= best_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    floor_high_r  <= (ENERGY_HALF_W + SCALE_W)'(i_energy[ENERGY_W-1:ENERGY_HALF_W]) *
                     (ENERGY_HALF_W + SCALE_W)'(i_floor_scale);
    floor_low_r   <= (ENERGY_HALF_W + SCALE_W)'(i_energy[ENERGY_HALF_W-1:0]) *
                     (ENERGY_HALF_W + SCALE_W)'(i_floor_scale);
    floor_best_r <= best_power_r;
    floor_index_r <= best_index_r;
    floor_tie_r <= tie_index_r;
    floor_acc_r <= best_acc_r;
    floor_lean_r <= above_power_r > below_power_r;
  end

  // TEST
  logic [FLOOR_W-1:0] floor_total;
  logic [FLOOR_W-1:0] best_scaled;
  logic               done_r;
  logic               pass_r;
  logic [ CELL_W-1:0] index_r;
  logic [ CELL_W-1:0] tie_r;
  logic [2*ACC_W-1:0] acc_r;
  logic [POWER_W-1:0] best_r;
  logic               lean_r;

  assign floor_total = (FLOOR_W'(floor_high_r) << ENERGY_HALF_W) + FLOOR_W'(floor_low_r);
  assign best_scaled = FLOOR_W'(floor_best_r) << 4;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r <= 1'b0;
    end else begin
      done_r <= floor_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (floor_valid_r) begin
      pass_r  <= best_scaled >= floor_total;
      index_r <= floor_index_r;
      tie_r   <= floor_tie_r;
      acc_r   <= floor_acc_r;
      best_r  <= floor_best_r;
      lean_r  <= floor_lean_r;
    end
  end

  assign o_done       = done_r;
  assign o_pass       = pass_r;
  assign o_best_index = index_r;
  assign o_best_i     = acc_r[ACC_W+:ACC_W];
  assign o_best_q     = acc_r[ACC_W-1:0];
  assign o_best_power = best_r;
  assign o_best_lean  = lean_r;
  assign o_tie_index  = tie_r;

`ifndef SYNTHESIS
  property p_cells_in_order;
    @(posedge i_clk) disable iff (!i_rst_n) power_valid_r && (power_index_r != '0) |-> $past(
        power_valid_r
    );
  endproperty
  a_cells_in_order :
  assert property (p_cells_in_order);

  // IDLE HOLD
  property p_part_held;
    @(posedge i_clk) disable iff (!i_rst_n) !i_result_valid |=> $stable(
        {part_index_r, part_acc_r, i_high_r, i_cross_r, i_low_r, q_high_r, q_cross_r, q_low_r}
    );
  endproperty
  a_part_held :
  assert property (p_part_held);

  property p_power_held;
    @(posedge i_clk) disable iff (!i_rst_n) !part_valid_r |=> $stable(
        {power_index_r, power_acc_r, power_r}
    );
  endproperty
  a_power_held :
  assert property (p_power_held);
`endif

endmodule

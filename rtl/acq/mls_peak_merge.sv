// Job-end merge of the four candidate lists with circular exclusion.
module mls_peak_merge
  import mls_pkg::*;
#(
    parameter int unsigned FFT_POINTS = 65536,
    parameter int unsigned LISTS = 4,
    parameter int unsigned DEPTH = CANDIDATES,
    parameter int unsigned KEY_W = 25
) (
    input  logic                                            i_clk,
    input  logic                                            i_rst_n,
    input  logic                                            i_start,
    input  logic [   POINT_W-1:0]                           i_window,
    input  logic [     POINT_W:0]                           i_window_far,
    input  logic [   POINT_W-1:0]                           i_tau_mask,
    input  logic [     LISTS-1:0][  DEPTH-1:0]              i_valid,
    input  logic [     LISTS-1:0][  DEPTH-1:0][  KEY_W-1:0] i_key,
    input  logic [     LISTS-1:0][  DEPTH-1:0][POINT_W-1:0] i_tau,
    input  logic [     LISTS-1:0][  DEPTH-1:0][       15:0] i_power,
    input  logic [     LISTS-1:0][  DEPTH-1:0][        7:0] i_exponent,
    input  logic [     LISTS-1:0][  DEPTH-1:0][        7:0] i_bin,
    output logic                                            o_busy,
    output logic                                            o_done,
    output logic [           3:0]                           o_count,
    output logic [CANDIDATES-1:0][POINT_W-1:0]              o_tau,
    output logic [CANDIDATES-1:0][       15:0]              o_power,
    output logic [CANDIDATES-1:0][        7:0]              o_exponent,
    output logic [CANDIDATES-1:0][        7:0]              o_bin
);

  localparam int unsigned PTR_W = $clog2(DEPTH + 1);
  localparam int unsigned LIST_W = (LISTS > 1) ? $clog2(LISTS) : 1;

  function automatic logic in_window(
      input logic [POINT_W-1:0] tau_a, input logic [POINT_W-1:0] tau_b,
      input logic [POINT_W-1:0] window, input logic [POINT_W:0] window_far,
      input logic [POINT_W-1:0] tau_mask);
    logic [POINT_W-1:0] distance;
    distance = (tau_a - tau_b) & tau_mask;
    return (distance < window) || ({1'b0, distance} > window_far);
  endfunction

  // HEAD PICK
  logic                         picking_r;
  logic [ LISTS-1:0][PTR_W-1:0] head_r;
  logic [ LISTS-1:0]            head_valid;
  logic [ LISTS-1:0][KEY_W-1:0] head_key;
  logic                         best_valid;
  logic [LIST_W-1:0]            best;

  always_comb begin
    for (int l = 0; l < LISTS; l++) begin
      head_valid[l] = 1'b0;
      head_key[l]   = '0;
      for (int j = 0; j < DEPTH; j++) begin
        if (head_r[l] == PTR_W'(j)) begin
          head_valid[l] = i_valid[l][j];
          head_key[l]   = i_key[l][j];
        end
      end
    end
  end

  // Ties go to the lower list, so only a strictly larger key takes over.
  always_comb begin
    best_valid = 1'b0;
    best       = '0;
    for (int l = 0; l < LISTS; l++) begin
      if (head_valid[l] && (!best_valid || (head_key[l] > head_key[best]))) begin
        best_valid = 1'b1;
        best       = LIST_W'(l);
      end
    end
  end

  // PICKED ENTRY
  logic               pick_valid_r;
  logic [POINT_W-1:0] pick_tau_r;
  logic [       15:0] pick_power_r;
  logic [        7:0] pick_exponent_r;
  logic [        7:0] pick_bin_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      picking_r    <= 1'b0;
      head_r       <= '0;
      pick_valid_r <= 1'b0;
    end else begin
      pick_valid_r <= picking_r && best_valid;
      if (i_start) begin
        picking_r <= 1'b1;
        head_r    <= '0;
      end else if (picking_r) begin
        if (!best_valid) begin
          picking_r <= 1'b0;
        end else begin
          head_r[best] <= head_r[best] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    pick_tau_r      <= i_tau[best][head_r[best][PTR_W-2:0]];
    pick_power_r    <= i_power[best][head_r[best][PTR_W-2:0]];
    pick_exponent_r <= i_exponent[best][head_r[best][PTR_W-2:0]];
    pick_bin_r      <= i_bin[best][head_r[best][PTR_W-2:0]];
  end

  // EXCLUSION AGAINST KEPT ENTRIES
  logic [           3:0]              count_r;
  logic [CANDIDATES-1:0][POINT_W-1:0] kept_tau_r;
  logic [CANDIDATES-1:0][       15:0] kept_power_r;
  logic [CANDIDATES-1:0][        7:0] kept_exponent_r;
  logic [CANDIDATES-1:0][        7:0] kept_bin_r;
  logic                               excluded;
  logic                               room;

  always_comb begin
    excluded = 1'b0;
    for (int k = 0; k < CANDIDATES; k++) begin
      if ((4'(k) < count_r) && in_window(
              pick_tau_r, kept_tau_r[k], i_window, i_window_far, i_tau_mask
          )) begin
        excluded = 1'b1;
      end
    end
  end

  assign room = count_r < 4'(CANDIDATES);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else if (i_start) begin
      count_r <= '0;
    end else if (pick_valid_r && !excluded && room) begin
      count_r <= count_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < CANDIDATES; k++) begin
      if (pick_valid_r && !excluded && (count_r == 4'(k))) begin
        kept_tau_r[k]      <= pick_tau_r;
        kept_power_r[k]    <= pick_power_r;
        kept_exponent_r[k] <= pick_exponent_r;
        kept_bin_r[k]      <= pick_bin_r;
      end
    end
  end

  // COMPLETION
  logic busy_r;
  logic done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      done_r <= 1'b0;
    end else begin
      done_r <= busy_r && !i_start && !picking_r && !pick_valid_r;
      if (i_start) begin
        busy_r <= 1'b1;
      end else if (!picking_r && !pick_valid_r) begin
        busy_r <= 1'b0;
      end
    end
  end

  assign o_busy  = busy_r;
  assign o_done  = done_r;
  assign o_count = count_r;

  always_comb begin
    for (int k = 0; k < CANDIDATES; k++) begin
      o_tau[k]      = (4'(k) < count_r) ? kept_tau_r[k] : '0;
      o_power[k]    = (4'(k) < count_r) ? kept_power_r[k] : '0;
      o_exponent[k] = (4'(k) < count_r) ? kept_exponent_r[k] : '0;
      o_bin[k]      = (4'(k) < count_r) ? kept_bin_r[k] : '0;
    end
  end

`ifndef SYNTHESIS
  a_tau_mask :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pick_valid_r |-> (i_tau_mask == POINT_W'(FFT_POINTS - 1)) || (i_tau_mask == POINT_W'(FFT_POINTS / 2 - 1)));
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= 4'(CANDIDATES));
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !busy_r);
`endif

endmodule

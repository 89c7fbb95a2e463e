// One candidate list of the peak search, taking one point per cycle.
module mls_peak_list
  import mls_pkg::*;
#(
    parameter int unsigned FFT_POINTS = 65536,
    parameter int unsigned DEPTH = CANDIDATES,
    parameter int unsigned KEY_W = 25
) (
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  logic        [POINT_W-1:0]              i_window,      // W
    input  logic        [  POINT_W:0]              i_window_far,  // period - W, clamped at 0
    input  logic        [POINT_W-1:0]              i_tau_mask,    // period - 1
    input  logic                                   i_clear,
    input  logic                                   i_valid,
    input  logic        [  KEY_W-1:0]              i_key,
    input  logic        [POINT_W-1:0]              i_tau,
    input  logic        [       15:0]              i_power,
    input  logic        [        7:0]              i_exponent,
    input  logic signed [        7:0]              i_bin,
    output logic        [  DEPTH-1:0]              o_valid,
    output logic        [  DEPTH-1:0][  KEY_W-1:0] o_key,
    output logic        [  DEPTH-1:0][POINT_W-1:0] o_tau,
    output logic        [  DEPTH-1:0][       15:0] o_power,
    output logic        [  DEPTH-1:0][        7:0] o_exponent,
    output logic        [  DEPTH-1:0][        7:0] o_bin
);

  localparam int unsigned POS_W = $clog2(DEPTH + 1);

  // LIST
  logic [  DEPTH-1:0]              valid_r;
  logic [  DEPTH-1:0][  KEY_W-1:0] key_r;
  logic [  DEPTH-1:0][POINT_W-1:0] tau_r;
  logic [  DEPTH-1:0][       15:0] power_r;
  logic [  DEPTH-1:0][        7:0] exponent_r;
  logic [  DEPTH-1:0][        7:0] bin_r;

  // POINT UNDER DECISION
  // Its comparison bits refer to the list as it stands in the same cycle,
  // because they were routed through the previous update with the entries.
  logic                            dec_valid_r;
  logic                            dec_clear_r;
  logic [  KEY_W-1:0]              dec_key_r;
  logic [POINT_W-1:0]              dec_tau_r;
  logic [       15:0]              dec_power_r;
  logic [        7:0]              dec_exponent_r;
  logic [        7:0]              dec_bin_r;
  logic [  DEPTH-1:0]              dec_geq_r;  // entry >= point
  logic [  DEPTH-1:0]              dec_win_r;  // entry within the window of the point

  function automatic logic in_window(
      input logic [POINT_W-1:0] tau_a, input logic [POINT_W-1:0] tau_b,
      input logic [POINT_W-1:0] window, input logic [POINT_W:0] window_far,
      input logic [POINT_W-1:0] tau_mask);
    logic [POINT_W-1:0] distance;
    distance = (tau_a - tau_b) & tau_mask;
    return (distance < window) || ({1'b0, distance} > window_far);
  endfunction

  // DECISION AND ROUTING
  // The list is worked out inside the register block and only in cycles that take or decide
  // a point, so an idle list holds every register. Entries past the valid ones are don't-care.
  logic list_update;

  assign list_update = i_valid || i_clear || dec_valid_r || dec_clear_r;

  always_ff @(posedge i_clk) begin
    logic [DEPTH-1:0]              win_hit;
    logic                          beats_window;
    logic                          insert;
    logic [DEPTH-1:0]              keep;
    logic [POS_W-1:0]              rank;
    logic [POS_W-1:0]              new_pos;
    logic [POS_W-1:0]              new_count;
    logic [DEPTH-1:0][  POS_W-1:0] target;
    logic [DEPTH-1:0]              in_geq;
    logic [DEPTH-1:0]              in_win;
    logic [DEPTH-1:0]              valid_nxt;
    logic [DEPTH-1:0][  KEY_W-1:0] key_nxt;
    logic [DEPTH-1:0][POINT_W-1:0] tau_nxt;
    logic [DEPTH-1:0][       15:0] power_nxt;
    logic [DEPTH-1:0][        7:0] exponent_nxt;
    logic [DEPTH-1:0][        7:0] bin_nxt;
    logic [DEPTH-1:0]              geq_nxt;
    logic [DEPTH-1:0]              win_nxt;

    if (!i_rst_n) begin
      valid_r <= '0;
    end else if (list_update) begin
      // decision
      win_hit      = valid_r & dec_win_r;
      beats_window = ~|(win_hit & dec_geq_r);
      if (dec_clear_r) begin
        insert = dec_valid_r;
        keep   = '0;
      end else if (|win_hit) begin
        insert = dec_valid_r && beats_window;
        keep   = insert ? (valid_r & ~win_hit) : valid_r;
      end else begin
        insert = dec_valid_r && (!valid_r[DEPTH-1] || !dec_geq_r[DEPTH-1]);
        keep   = valid_r;
      end

      // ranks of the kept entries
      rank    = '0;
      new_pos = '0;
      for (int j = 0; j < DEPTH; j++) begin
        target[j] = rank + POS_W'(insert && !dec_geq_r[j]);
        if (keep[j]) begin
          rank = rank + 1'b1;
          if (dec_geq_r[j]) begin
            new_pos = new_pos + 1'b1;
          end
        end
      end
      new_count = rank + POS_W'(insert);

      // comparisons of the incoming point
      for (int j = 0; j < DEPTH; j++) begin
        in_geq[j] = key_r[j] >= i_key;
        in_win[j] = in_window(i_tau, tau_r[j], i_window, i_window_far, i_tau_mask);
      end

      // routing
      for (int i = 0; i < DEPTH; i++) begin
        valid_nxt[i]    = POS_W'(i) < new_count;
        key_nxt[i]      = '0;
        tau_nxt[i]      = '0;
        power_nxt[i]    = '0;
        exponent_nxt[i] = '0;
        bin_nxt[i]      = '0;
        geq_nxt[i]      = 1'b0;
        win_nxt[i]      = 1'b0;
        if (insert && (new_pos == POS_W'(i))) begin
          key_nxt[i]      = dec_key_r;
          tau_nxt[i]      = dec_tau_r;
          power_nxt[i]    = dec_power_r;
          exponent_nxt[i] = dec_exponent_r;
          bin_nxt[i]      = dec_bin_r;
          geq_nxt[i]      = dec_key_r >= i_key;
          win_nxt[i]      = in_window(i_tau, dec_tau_r, i_window, i_window_far, i_tau_mask);
        end else begin
          for (int j = 0; j < DEPTH; j++) begin
            if (keep[j] && (target[j] == POS_W'(i))) begin
              key_nxt[i]      = key_r[j];
              tau_nxt[i]      = tau_r[j];
              power_nxt[i]    = power_r[j];
              exponent_nxt[i] = exponent_r[j];
              bin_nxt[i]      = bin_r[j];
              geq_nxt[i]      = in_geq[j];
              win_nxt[i]      = in_win[j];
            end
          end
        end
      end

      valid_r        <= valid_nxt;
      key_r          <= key_nxt;
      tau_r          <= tau_nxt;
      power_r        <= power_nxt;
      exponent_r     <= exponent_nxt;
      bin_r          <= bin_nxt;
      dec_key_r      <= i_key;
      dec_tau_r      <= i_tau;
      dec_power_r    <= i_power;
      dec_exponent_r <= i_exponent;
      dec_bin_r      <= i_bin;
      dec_geq_r      <= geq_nxt;
      dec_win_r      <= win_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dec_valid_r <= 1'b0;
      dec_clear_r <= 1'b0;
    end else begin
      dec_valid_r <= i_valid;
      dec_clear_r <= i_clear;
    end
  end

  assign o_valid    = valid_r;
  assign o_key      = key_r;
  assign o_tau      = tau_r;
  assign o_power    = power_r;
  assign o_exponent = exponent_r;
  assign o_bin      = bin_r;

`ifndef SYNTHESIS
  a_tau_mask :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> (i_tau_mask == POINT_W'(FFT_POINTS - 1)) || (i_tau_mask == POINT_W'(FFT_POINTS / 2 - 1)));
  // Entries stay packed at the top and sorted by key.
  property p_packed;
    @(posedge i_clk) disable iff (!i_rst_n) (valid_r & (valid_r + 1'b1)) == '0;
  endproperty
  a_packed :
  assert property (p_packed);

  for (genvar j = 1; j < DEPTH; j++) begin : g_sorted
    a_sorted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[j] |-> (valid_r[j-1] && (key_r[j-1] >= key_r[j])));
  end
`endif

endmodule

// Cover point of an L1C channel losing lock while its handover runs.
module mls_cover_handover_loss
  import mls_pkg::*;
#(
    parameter int unsigned CHANNELS = 32
) (
    input logic        i_clk,
    input logic        i_rst_n,
    input logic        i_abort_valid,
    input chan_state_e i_chan_state[CHANNELS]
);

  localparam int unsigned WINDOW = 2 * CHANNELS;  // aborts leave one per cycle after the loss

  logic [CHANNELS-1:0] track_r;
  logic [CHANNELS-1:0] loss;
  logic [7:0]          since_loss_r;

  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      loss[c] = track_r[c] && (i_chan_state[c] == ST_COAST);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_r      <= '0;
      since_loss_r <= '1;
    end else begin
      for (int c = 0; c < CHANNELS; c++) begin
        track_r[c] <= (i_chan_state[c] == ST_TRACK);
      end
      if (|loss) begin
        since_loss_r <= '0;
      end else if (since_loss_r != '1) begin
        since_loss_r <= since_loss_r + 1'b1;
      end
    end
  end

  // an abort of a marked target right after a loss of lock, not a stop or a load
  c_handover_loss : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_abort_valid && ((|loss) || (since_loss_r < 8'(WINDOW))));

endmodule

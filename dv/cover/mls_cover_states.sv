// Cover points of the channel states and their changes.
module mls_cover_states
  import mls_pkg::*;
#(
    parameter int unsigned CHANNELS = 32
) (
    input logic        i_clk,
    input logic        i_rst_n,
    input chan_state_e i_chan_state[CHANNELS]
);

  for (genvar c = 0; c < CHANNELS; c++) begin : g_channel
    logic [2:0] previous_r;
    logic [2:0] state;
    logic [5:0] change;

    assign state  = 3'(i_chan_state[c]);
    assign change = {previous_r, state};

    always_ff @(posedge i_clk) begin
      previous_r <= state;
    end

    // a change coded as from * 8 + to
    covergroup cg_state @(posedge i_clk);
      option.per_instance = 0;
      cp_state : coverpoint state iff (i_rst_n) {
        bins idle = {3'd0};
        bins pull_in = {3'd1};
        bins track = {3'd2};
        bins coast = {3'd3};
        bins reacq = {3'd4};
        bins lost = {3'd5};
        bins error = {3'd6};
      }
      cp_change : coverpoint change iff (i_rst_n && (previous_r != state)) {
        bins idle_to_pull_in = {6'd1};
        bins idle_to_track = {6'd2};
        bins idle_to_coast = {6'd3};
        bins idle_to_reacq = {6'd4};
        bins idle_to_lost = {6'd5};
        bins idle_to_error = {6'd6};
        bins pull_in_to_idle = {6'd8};
        bins pull_in_to_track = {6'd10};
        bins pull_in_to_coast = {6'd11};
        bins pull_in_to_reacq = {6'd12};
        bins pull_in_to_lost = {6'd13};
        bins pull_in_to_error = {6'd14};
        bins track_to_idle = {6'd16};
        bins track_to_pull_in = {6'd17};
        bins track_to_coast = {6'd19};
        bins track_to_reacq = {6'd20};
        bins track_to_lost = {6'd21};
        bins track_to_error = {6'd22};
        bins coast_to_idle = {6'd24};
        bins coast_to_pull_in = {6'd25};
        bins coast_to_track = {6'd26};
        bins coast_to_reacq = {6'd28};
        bins coast_to_lost = {6'd29};
        bins coast_to_error = {6'd30};
        bins reacq_to_idle = {6'd32};
        bins reacq_to_pull_in = {6'd33};
        bins reacq_to_track = {6'd34};
        bins reacq_to_coast = {6'd35};
        bins reacq_to_lost = {6'd37};
        bins reacq_to_error = {6'd38};
        bins lost_to_idle = {6'd40};
        bins lost_to_pull_in = {6'd41};
        bins lost_to_track = {6'd42};
        bins lost_to_coast = {6'd43};
        bins lost_to_reacq = {6'd44};
        bins lost_to_error = {6'd46};
        bins error_to_idle = {6'd48};
        bins error_to_pull_in = {6'd49};
        bins error_to_track = {6'd50};
        bins error_to_coast = {6'd51};
        bins error_to_reacq = {6'd52};
        bins error_to_lost = {6'd53};
      }
    endgroup

    cg_state states = new;
  end

endmodule

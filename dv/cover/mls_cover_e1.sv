// Cover points of the Galileo E1 channels and E1C jobs.
module mls_cover_e1
  import mls_pkg::*;
#(
    parameter int unsigned CHANNELS = 32
) (
    input logic        i_clk,
    input logic        i_rst_n,
    input chan_cfg_t   i_chan_cfg  [CHANNELS],
    input chan_state_e i_chan_state[CHANNELS],
    input logic        i_job_valid,
    input logic        i_job_ready,
    input acq_job_t    i_job,
    input logic        i_cand_valid,
    input logic        i_cand_ready,
    input acq_job_t    i_cand_job
);

  // CHANNELS BY SIGNAL AND STATE
  logic [CHANNELS-1:0] e1_track;
  logic [CHANNELS-1:0] e1_reacq;
  logic [CHANNELS-1:0] e1_error;
  logic [CHANNELS-1:0] l1c_track;
  logic [CHANNELS-1:0] l1c_reacq;

  for (genvar c = 0; c < CHANNELS; c++) begin : g_channel
    assign e1_track[c]  = (i_chan_cfg[c].signal_type == SIG_E1) && (i_chan_state[c] == ST_TRACK);
    assign e1_reacq[c]  = (i_chan_cfg[c].signal_type == SIG_E1) && (i_chan_state[c] == ST_REACQ);
    assign e1_error[c]  = (i_chan_cfg[c].signal_type == SIG_E1) && (i_chan_state[c] == ST_ERROR);
    assign l1c_track[c] = (i_chan_cfg[c].signal_type == SIG_L1C) && (i_chan_state[c] == ST_TRACK);
    assign l1c_reacq[c] = (i_chan_cfg[c].signal_type == SIG_L1C) && (i_chan_state[c] == ST_REACQ);
  end

  // JOBS
  logic e1c_job;
  logic e1c_confirm;

  assign e1c_job     = i_job_valid && i_job_ready && (i_job.signal_type == ACQ_E1C);
  assign e1c_confirm = i_cand_valid && i_cand_ready && (i_cand_job.signal_type == ACQ_E1C);

  c_e1_track : cover property (@(posedge i_clk) disable iff (!i_rst_n) |e1_track);
  c_e1_beside_l1c : cover property (@(posedge i_clk) disable iff (!i_rst_n) |e1_track && |l1c_track);
  c_e1_reacq_beside_l1c : cover property (@(posedge i_clk) disable iff (!i_rst_n) |e1_reacq && |l1c_reacq);
  c_e1_error : cover property (@(posedge i_clk) disable iff (!i_rst_n) |e1_error);
  c_e1c_job : cover property (@(posedge i_clk) disable iff (!i_rst_n) e1c_job);
  c_e1c_half_bin : cover property (@(posedge i_clk) disable iff (!i_rst_n) e1c_job && i_job.half_bin);
  c_e1c_confirm : cover property (@(posedge i_clk) disable iff (!i_rst_n) e1c_confirm);

endmodule

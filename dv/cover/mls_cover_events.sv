// Cover points of the event codes and the verification outcomes.
module mls_cover_events
  import mls_pkg::*;
(
    input logic        i_clk,
    input logic        i_rst_n,
    input logic        i_loop_valid,
    input logic        i_loop_ready,
    input event_t      i_loop,
    input logic        i_load_valid,
    input logic        i_load_ready,
    input event_t      i_load,
    input logic        i_tb_valid,
    input logic        i_tb_ready,
    input event_t      i_tb,
    input logic        i_ver_valid,
    input logic        i_ver_ready,
    input event_t      i_ver,
    input logic        i_acq_valid,
    input logic        i_acq_ready
);

  logic loop_taken;
  logic load_taken;
  logic tb_taken;
  logic ver_taken;
  logic acq_taken;

  assign loop_taken = i_loop_valid && i_loop_ready;
  assign load_taken = i_load_valid && i_load_ready;
  assign tb_taken   = i_tb_valid && i_tb_ready;
  assign ver_taken  = i_ver_valid && i_ver_ready;
  assign acq_taken  = i_acq_valid && i_acq_ready;

  function automatic logic seen(input event_code_e code);
    return (loop_taken && (i_loop.code == code)) || (load_taken && (i_load.code == code))
        || (tb_taken && (i_tb.code == code)) || (ver_taken && (i_ver.code == code))
        || (acq_taken && (code == EV_ACQ_RESULT));
  endfunction

  // every code from any source
  c_ev_acq_result : cover property (@(posedge i_clk) disable iff (!i_rst_n) seen(EV_ACQ_RESULT));
  c_ev_confirm : cover property (@(posedge i_clk) disable iff (!i_rst_n) seen(EV_CONFIRM));
  c_ev_loss_of_lock : cover property (@(posedge i_clk) disable iff (!i_rst_n) seen(EV_LOSS_OF_LOCK));
  c_ev_lost : cover property (@(posedge i_clk) disable iff (!i_rst_n) seen(EV_LOST));
  c_ev_load_late : cover property (@(posedge i_clk) disable iff (!i_rst_n) seen(EV_LOAD_LATE));
  c_ev_update_late : cover property (@(posedge i_clk) disable iff (!i_rst_n) seen(EV_UPDATE_LATE));
  c_ev_handover_abort : cover property (@(posedge i_clk) disable iff (!i_rst_n) seen(EV_HANDOVER_ABORT));
  c_ev_handover_done : cover property (@(posedge i_clk) disable iff (!i_rst_n) seen(EV_HANDOVER_DONE));
  c_ev_reacq_done : cover property (@(posedge i_clk) disable iff (!i_rst_n) seen(EV_REACQ_DONE));
  c_ev_parity : cover property (@(posedge i_clk) disable iff (!i_rst_n) seen(EV_PARITY));
  c_ev_reload_fail : cover property (@(posedge i_clk) disable iff (!i_rst_n) seen(EV_RELOAD_FAIL));
  c_ev_load_done : cover property (@(posedge i_clk) disable iff (!i_rst_n) seen(EV_LOAD_DONE));
  c_ev_load_error : cover property (@(posedge i_clk) disable iff (!i_rst_n) seen(EV_LOAD_ERROR));
  c_ev_fe_slip : cover property (@(posedge i_clk) disable iff (!i_rst_n) seen(EV_FE_SLIP));
  c_ev_fe_down : cover property (@(posedge i_clk) disable iff (!i_rst_n) seen(EV_FE_DOWN));
  c_ev_sync : cover property (@(posedge i_clk) disable iff (!i_rst_n) seen(EV_SYNC));
  c_ev_cycle_slip : cover property (@(posedge i_clk) disable iff (!i_rst_n) seen(EV_CYCLE_SLIP));
  c_ev_snap_drop : cover property (@(posedge i_clk) disable iff (!i_rst_n) seen(EV_SNAP_DROP));
  c_ev_track : cover property (@(posedge i_clk) disable iff (!i_rst_n) seen(EV_TRACK));
  c_ev_job_aborted : cover property (@(posedge i_clk) disable iff (!i_rst_n) seen(EV_JOB_ABORTED));
  c_ev_load_refused : cover property (@(posedge i_clk) disable iff (!i_rst_n) seen(EV_LOAD_REFUSED));
  c_ev_chan_error : cover property (@(posedge i_clk) disable iff (!i_rst_n) seen(EV_CHAN_ERROR));
  c_ev_cl_done : cover property (@(posedge i_clk) disable iff (!i_rst_n) seen(EV_CL_DONE));
  c_ev_handover_cm : cover property (@(posedge i_clk) disable iff (!i_rst_n) seen(EV_HANDOVER_CM));

  // verification task kinds and outcomes
  logic ver_pass;
  logic ver_unsupported;
  logic ver_bad_setting;

  assign ver_pass        = i_ver.flags[0];
  assign ver_unsupported = i_ver.flags[1];
  assign ver_bad_setting = i_ver.flags[2];

  c_confirm_pass : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      ver_taken && (i_ver.code == EV_CONFIRM) && ver_pass);
  c_confirm_fail : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      ver_taken && (i_ver.code == EV_CONFIRM) && !ver_pass && !ver_unsupported && !ver_bad_setting);
  c_confirm_unsupported : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      ver_taken && (i_ver.code == EV_CONFIRM) && ver_unsupported);
  c_confirm_bad_setting : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      ver_taken && (i_ver.code == EV_CONFIRM) && ver_bad_setting);
  c_cl_pass : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      ver_taken && (i_ver.code == EV_CL_DONE) && ver_pass);
  c_cl_fail : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      ver_taken && (i_ver.code == EV_CL_DONE) && !ver_pass);
  c_handover_cm_pass : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      ver_taken && (i_ver.code == EV_HANDOVER_CM) && ver_pass);
  c_handover_cm_fail : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      ver_taken && (i_ver.code == EV_HANDOVER_CM) && !ver_pass);
  c_handover_done : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      ver_taken && (i_ver.code == EV_HANDOVER_DONE) && ver_pass);
  c_handover_abort : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      ver_taken && (i_ver.code == EV_HANDOVER_ABORT));
  c_reacq_pass : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      ver_taken && (i_ver.code == EV_REACQ_DONE) && ver_pass);
  c_reacq_fail : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      ver_taken && (i_ver.code == EV_REACQ_DONE) && !ver_pass);

endmodule

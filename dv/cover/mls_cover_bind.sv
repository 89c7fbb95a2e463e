// Binds of the test plan's cover points into the design for the coverage builds.
module mls_cover_bind;

  bind mls_gnss mls_cover_states #(
      .CHANNELS(CHANNELS)
  ) u_cover_states (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_chan_state(chan_state)
  );

  bind mls_gnss mls_cover_e1 #(
      .CHANNELS(CHANNELS)
  ) u_cover_e1 (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_chan_cfg  (chan_cfg),
      .i_chan_state(chan_state),
      .i_job_valid (job_valid),
      .i_job_ready (job_ready),
      .i_job       (job),
      .i_cand_valid(cand_valid),
      .i_cand_ready(cand_ready),
      .i_cand_job  (cand_job)
  );

  bind mls_dma_rings mls_cover_events u_cover_events (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_loop_valid(i_loop_ev_valid),
      .i_loop_ready(o_loop_ev_ready),
      .i_loop      (i_loop_ev),
      .i_load_valid(i_load_ev_valid),
      .i_load_ready(o_load_ev_ready),
      .i_load      (i_load_ev),
      .i_tb_valid  (i_tb_ev_valid),
      .i_tb_ready  (o_tb_ev_ready),
      .i_tb        (i_tb_ev),
      .i_ver_valid (i_ver_ev_valid),
      .i_ver_ready (o_ver_ev_ready),
      .i_ver       (i_ver_ev),
      .i_acq_valid (i_acq_valid),
      .i_acq_ready (o_acq_ready)
  );

  bind mls_regs mls_cover_irq #(
      .IRQ_BITS(IRQ_BITS),
      .ERR_BITS(ERR_BITS)
  ) u_cover_irq (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_irq_set(irq_set),
      .i_err_set(err_set)
  );

  bind mls_fft_seq mls_cover_fft u_cover_fft (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_phase       (phase_r),
      .i_setup_first (setup_first),
      .i_setup_last  (setup_last),
      .i_setup_radix2(setup_radix2),
      .i_setup_fused (setup_fused),
      .i_start       ((state_r == mls_acq_pkg::SEQ_SETUP) && (state_nxt == mls_acq_pkg::SEQ_START))
  );

  bind mls_fe_port mls_cover_format #(
      .SAMPLE_WIDTH(SAMPLE_WIDTH)
  ) u_cover_format (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_enable(i_enable),
      .i_pop   (i_pop),
      .i_format(i_format)
  );

  bind mls_peak_list mls_cover_peak_wrap #(
      .POINT_W(POINT_W),
      .DEPTH  (DEPTH)
  ) u_cover_peak_wrap (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (i_valid),
      .i_list_valid(valid_r),
      .i_in_window (in_win),
      .i_list_tau  (tau_r),
      .i_tau       (i_tau),
      .i_window    (i_window)
  );

  bind mls_loop mls_cover_parity_track u_cover_parity_track (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_dump_valid(i_dump_valid),
      .i_dump_pop  (o_dump_pop),
      .i_dump      (i_dump)
  );

  bind mls_regs_chan mls_cover_reprogram #(
      .LANES(2)
  ) u_cover_reprogram (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_boundary_frozen({bnd_valid_r[1] && frozen_view[bnd_channel_r[1]],
                          bnd_valid_r[0] && frozen_view[bnd_channel_r[0]]}),
      .i_boundary_held  ({bnd_sample_r[1] <= stamp_view[bnd_channel_r[1]],
                          bnd_sample_r[0] <= stamp_view[bnd_channel_r[0]]}),
      .i_boundary_commit({commit_write && bnd_valid_r[1] && (bnd_channel_r[1] == acc_index),
                          commit_write && bnd_valid_r[0] && (bnd_channel_r[0] == acc_index)})
  );

  bind mls_lane mls_cover_code_change u_cover_code_change (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_code_change (i_code_change),
      .i_chan_cfg    (i_chan_cfg),
      .i_load_pending(load_pending)
  );

  bind mls_acq_capture mls_cover_capture_gap u_cover_capture_gap (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_state(state_r),
      .i_take (take),
      .i_bad  (band.bad)
  );

  bind mls_loop mls_cover_handover_loss #(
      .CHANNELS(CHANNELS)
  ) u_cover_handover_loss (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_abort_valid(o_vabort_valid),
      .i_chan_state (o_chan_state)
  );

endmodule

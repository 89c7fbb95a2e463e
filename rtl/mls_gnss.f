pkg/mls_pkg.sv
pkg/mls_axi_pkg.sv
acq/mls_acq_pkg.sv
host/mls_host_pkg.sv
track/mls_lane_pkg.sv
track/mls_loop_pkg.sv
track/mls_verify_pkg.sv
common/mls_cdc_fifo.sv
common/mls_clock_gate.sv
common/mls_code_gen.sv
common/mls_lfsr_jump.sv
common/mls_cordic.sv
common/mls_ram_1p.sv
common/mls_ram_1r1w.sv
common/mls_sync.sv
acq/mls_acq_capture.sv
acq/mls_fft.sv
acq/mls_fft_buffer.sv
acq/mls_fft_butterfly.sv
acq/mls_fft_pass.sv
acq/mls_fft_seq.sv
acq/mls_fft_stream.sv
acq/mls_fft_twiddle.sv
acq/mls_fft_twiddle_rom.sv
acq/mls_peak.sv
acq/mls_peak_list.sv
acq/mls_peak_merge.sv
acq/mls_replica.sv
acq/mls_replica_code.sv
fe/mls_fe_histogram.sv
fe/mls_fe_blank.sv
fe/mls_fe_port.sv
fe/mls_snapshot.sv
fe/mls_timebase.sv
host/mls_dma.sv
host/mls_dma_axi_rd.sv
host/mls_dma_axi_wr.sv
host/mls_dma_events.sv
host/mls_dma_regs.sv
host/mls_dma_rings.sv
host/mls_dma_stage.sv
host/mls_regs.sv
host/mls_regs_axil.sv
host/mls_regs_chan.sv
host/mls_regs_fe.sv
host/mls_regs_jobq.sv
track/mls_lane.sv
track/mls_lane_acc.sv
track/mls_lane_apply.sv
track/mls_lane_arms.sv
track/mls_lane_back.sv
track/mls_lane_codemem.sv
track/mls_lane_fifo.sv
track/mls_lane_writeback.sv
track/mls_lane_control.sv
track/mls_lane_nco.sv
track/mls_lane_pending.sv
track/mls_lane_recount.sv
track/mls_lane_jump.sv
track/mls_loop.sv
track/mls_loop_datapath.sv
track/mls_loop_events.sv
track/mls_loop_fsm.sv
track/mls_loop_handover.sv
track/mls_loop_inputs.sv
track/mls_loop_intake.sv
track/mls_loop_loads.sv
track/mls_loop_parity.sv
track/mls_loop_post.sv
track/mls_loop_program.sv
track/mls_loop_queue.sv
track/mls_loop_regs.sv
track/mls_loop_seq.sv
track/mls_loop_set.sv
track/mls_loop_sync.sv
track/mls_loop_word.sv
track/mls_verify.sv
track/mls_verify_cache.sv
track/mls_verify_decide.sv
track/mls_verify_dispatch.sv
track/mls_verify_dwells.sv
track/mls_verify_frame.sv
track/mls_verify_generators.sv
track/mls_verify_jump.sv
track/mls_verify_lfsr.sv
track/mls_verify_place.sv
track/mls_verify_phase.sv
track/mls_verify_pipe.sv
track/mls_verify_prop.sv
track/mls_verify_regs.sv
track/mls_verify_report.sv
track/mls_verify_seq.sv
track/mls_verify_setup.sv
track/mls_verify_tally.sv
track/mls_verify_task.sv
top/mls_gnss.sv

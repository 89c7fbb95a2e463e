mls_cover_states.sv
mls_cover_e1.sv
mls_cover_events.sv
mls_cover_irq.sv
mls_cover_fft.sv
mls_cover_format.sv
mls_cover_peak_wrap.sv
mls_cover_parity_track.sv
mls_cover_reprogram.sv
mls_cover_capture_gap.sv
mls_cover_handover_loss.sv
mls_cover_code_change.sv
mls_cover_bind.sv

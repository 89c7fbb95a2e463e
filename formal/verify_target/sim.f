../../rtl/pkg/mls_pkg.sv
../../rtl/track/mls_verify_pkg.sv
../../rtl/common/mls_ram_1r1w.sv
../../rtl/macros/fakeregfile_128x64.sv
../../rtl/macros/fakeregfile_32x46.sv
../../rtl/macros/fakeregfile_64x64.sv
../../rtl/track/mls_verify_dispatch.sv
mls_verify_target_prove.sv
mls_verify_target_prove_tb.sv

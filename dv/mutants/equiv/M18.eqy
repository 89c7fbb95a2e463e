[gold]
read_slang --keep-hierarchy -G CHANNELS=4 rtl/pkg/mls_pkg.sv rtl/pkg/mls_axi_pkg.sv rtl/host/mls_host_pkg.sv rtl/common/mls_ram_1p.sv rtl/host/mls_regs_axil.sv rtl/host/mls_regs_jobq.sv rtl/host/mls_regs_chan.sv rtl/host/mls_regs_fe.sv rtl/host/mls_regs.sv --top mls_regs
blackbox mls_regs_chan* mls_regs_jobq*
prep -top mls_regs
flatten

[gate]
read_slang --keep-hierarchy -G CHANNELS=4 rtl/pkg/mls_pkg.sv rtl/pkg/mls_axi_pkg.sv rtl/host/mls_host_pkg.sv rtl/common/mls_ram_1p.sv rtl/host/mls_regs_axil.sv rtl/host/mls_regs_jobq.sv rtl/host/mls_regs_chan.sv rtl/host/mls_regs_fe.sv mutant/mls_regs.sv --top mls_regs
blackbox mls_regs_chan* mls_regs_jobq*
prep -top mls_regs
flatten

[match *]
gold-nomatch local_rdata_r
gate-nomatch local_rdata_r
gold-nomatch local_done_r
gate-nomatch local_done_r
gold-nomatch *acc_done
gate-nomatch *acc_done
gold-nomatch *acc_rdata
gate-nomatch *acc_rdata

[strategy sat]
use sat
depth 5

[gold]
read_slang rtl/pkg/mls_pkg.sv rtl/track/mls_loop_pkg.sv rtl/common/mls_cordic.sv rtl/track/mls_loop_datapath.sv --top mls_loop_datapath
prep -top mls_loop_datapath

[gate]
read_slang rtl/pkg/mls_pkg.sv rtl/track/mls_loop_pkg.sv rtl/common/mls_cordic.sv mutant/mls_loop_datapath.sv --top mls_loop_datapath
prep -top mls_loop_datapath

[strategy sat]
use sat
depth 5

`verilator_config
// Toggle counts only for the units whose idle activity is measured.
coverage_off -file "*/rtl/fe/*"
coverage_off -file "*/rtl/host/*"
coverage_off -file "*/rtl/top/*"
coverage_off -file "*/rtl/pkg/*"
coverage_off -file "*/rtl/macros/*"
coverage_off -file "*/rtl/track/mls_lane*"
coverage_off -file "*/rtl/track/mls_loop*"
coverage_off -file "*/rtl/acq/mls_peak*"
coverage_off -file "*/rtl/common/*"
coverage_on -file "*/rtl/common/mls_lfsr_jump.sv"
coverage_on -file "*/rtl/track/mls_lane_jump.sv"
coverage_off -file "*/dv/*"

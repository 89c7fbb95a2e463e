# LIBRARIES
# The step has read the WC libraries alone. The macro views are the same files
# at every corner and are read once.
foreach corner $::env(PNR_CORNERS) {
  foreach library $::env(${corner}_LIB_FILES) {
    if {$library ni $::env(LIB_FILES)} {
      read_liberty $library
    }
  }
}

# CONSTRAINTS
# The written constraints name the WC library of the input driver, so the name
# is dropped and each mode takes the driver from its own libraries.
set scene_sdc $::env(OBJECTS_DIR)/scenes.sdc
write_sdc $scene_sdc
set source [open $scene_sdc]
set constraints [read $source]
close $source
regsub -all -- {-library \S+ } $constraints {} constraints
set target [open $scene_sdc w]
puts -nonewline $target $constraints
close $target

# MODES AND SCENES
# Each corner is timed in a mode of its own, so that its virtual I/O clocks
# take the latency of its own clock tree. In one shared mode they take a single
# latency that spans both trees, and hold repair pads every port path by the
# difference. The first mode takes the place of the default one.
foreach corner $::env(PNR_CORNERS) {
  read_sdc -mode $corner $scene_sdc
  define_scene $corner -mode $corner -liberty $::env(${corner}_LIB_FILES)
}
set_mode [lindex $::env(PNR_CORNERS) 0]

# The step's own reports need a scene named for each power and timing report.
set ::env(CORNERS) $::env(PNR_CORNERS)

# Sourced by a unit testbench script with its build folder and top modules. Sets cover_args, the
# Verilator arguments of a coverage build, and clears the folder that the runs write their data to.
cover_args=()
if [ "${DV_COVERAGE:-1}" != "0" ]; then
  export DV_COVERAGE_DIR="$1/coverage"
  rm -rf "$DV_COVERAGE_DIR"
  mkdir -p "$DV_COVERAGE_DIR"
  shift
  for top in "$@"; do
    echo "bind $top mls_cover_write u_cover_write ();"
  done > "$DV_COVERAGE_DIR/bind.sv"
  cover_args=(--coverage-line "$(dirname "${BASH_SOURCE[0]}")/mls_cover_write.sv" "$DV_COVERAGE_DIR/bind.sv"
    "$(dirname "${BASH_SOURCE[0]}")/cover_write.cpp")
fi

source $::env(PLATFORM_DIR)/liberty_suppressions.tcl

# The fast-corner libraries are read before the design, so that cells added by CTS find their LEF
# masters. syn/corners.tcl assigns them to the fast corner.
foreach file $::env(BC_LIB_FILES) {
  if {[lsearch -exact $::env(LIB_FILES) $file] < 0} {
    read_liberty $file
  }
}

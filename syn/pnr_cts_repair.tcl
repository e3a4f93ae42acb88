# =============================================================================
# pnr_cts_repair.tcl : timing repair after the clock tree, wider buffer limit
# =============================================================================

# Runs in place of the repair of the flow's clock-tree step, which is skipped
# (SKIP_CTS_REPAIR_TIMING). Blocks whose macros take write data straight from
# flops need several hold buffers on each data pin against the 50 ps hold
# time of the macro library, more than the repair's default limit of 20
# percent of the cells, so the limit is raised here.
repair_timing_helper -max_buffer_percent 50

if {[catch {detailed_placement} message]} {
  error "detailed placement after the clock-tree repair failed: $message"
}
check_placement -verbose

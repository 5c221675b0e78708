# =============================================================================
# drt_threads.tcl : thread count of detailed routing
# =============================================================================

# The router's memory grows with its thread count, so a large unit can be
# routed on fewer threads than the flow's other steps use
if {[info exists ::env(DRT_THREADS)] && $::env(DRT_THREADS) ne ""} {
  set_thread_count $::env(DRT_THREADS)
  puts "Detailed routing on $::env(DRT_THREADS) threads"
}

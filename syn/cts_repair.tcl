# Repair after clock tree synthesis, run in place of the flow's own repair
# (SKIP_CTS_REPAIR_TIMING) for the units named in the Makefile. The inputs
# that come from the chip ports keep their hold check at the ideal clock edge,
# about 180 ps ahead of the fill buffers' clock in the coherent requester, so
# its 518-bit GNT flit needs more hold buffers than the flow's cap of 20 % of
# the instances. The cap is raised to 40 %, and the rest is the flow's repair.
repair_timing_helper -max_buffer_percent 40

set result [catch { detailed_placement } msg]
if { $result != 0 } {
  error "Detailed placement failed after the CTS repair: $msg"
}
check_placement -verbose

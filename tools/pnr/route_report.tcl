# run by the flow's run target when the final report stopped, often at
# extraction after router violations; the figures then rest on the global
# route's parasitics

source $::env(SCRIPTS_DIR)/load.tcl
load_design 5_route.odb 5_route.sdc
set_propagated_clock [all_clocks]
estimate_parasitics -global_routing

set pnr_parasitics global_route
source [file join [file dirname [info script]] report.tcl]

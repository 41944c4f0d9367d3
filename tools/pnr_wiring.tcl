# Wiring check of a routed unit
#   PNR_ODB=DB PNR_WIRING_REPORT=FILE laypnr -exit tools/pnr_wiring.tcl

read_db $::env(PNR_ODB)

# Count opens, dead ends, rings and joints by metal alone
set faults [check_wiring]

set out [open $::env(PNR_WIRING_REPORT) w]
puts $out "wiring_faults $faults"
close $out

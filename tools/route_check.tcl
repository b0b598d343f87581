# laypnr hook after detailed routing: opens and dead ends by metal alone
set faults [check_wiring]
set channel [open $::env(REPORTS_DIR)/wiring.txt w]
puts $channel "wiring_faults $faults"
close $channel

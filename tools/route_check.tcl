# Reads the routed design named by ROUTED_DB and checks its wiring, by metal
# alone, for opens, dead ends, rings and joints. It prints the fault count and
# exits 1 on any fault; a missing design or a failed command also exits 1.
read_db $::env(ROUTED_DB)
set faults [check_wiring]
puts "wiring faults: $faults"
if {$faults != 0} {
  exit 1
}

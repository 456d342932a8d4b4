# wiring check of a routed layout, run by laypnr with RESULTS_DIR set
read_db $::env(RESULTS_DIR)/6_final.odb
puts "wiring_faults [check_wiring]"

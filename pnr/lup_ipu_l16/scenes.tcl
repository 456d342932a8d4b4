source $::env(PLATFORM_DIR)/setRC.tcl

# The platform's estimate stops at M7. M8 and M9 take the resistance of the
# platform's extraction rules at minimum width, as setRC.tcl does for the
# lower layers, and M7's capacitance, which their coupling and ground tables
# at minimum spacing match within a few percent.
set_layer_rc -layer M8 -resistance 8.44656E-03 -capacitance 1.47030E-01
set_layer_rc -layer M9 -resistance 8.89465E-03 -capacitance 1.47030E-01

# one mode per corner
set constraints [file join $::env(OBJECTS_DIR) scenes.sdc]
write_sdc $constraints
read_sdc -mode wc $constraints
read_sdc -mode bc $constraints
file delete $constraints
define_scene WC -mode wc -liberty $::env(WC_LIB_FILES)
define_scene BC -mode bc -liberty $::env(BC_LIB_FILES)

# The corners are left empty in make, so that the libraries are read once
# without a scene. Later scripts of the step loop over them by name.
set ::env(CORNERS) {WC BC}

source $::env(PLATFORM_DIR)/setRC.tcl

# a mode for each corner, both from the constraints just read
set constraints [file join $::env(OBJECTS_DIR) scenes.sdc]
write_sdc $constraints
read_sdc -mode wc $constraints
read_sdc -mode bc $constraints
file delete $constraints
define_scene WC -mode wc -liberty $::env(WC_LIB_FILES)
define_scene BC -mode bc -liberty $::env(BC_LIB_FILES)

# make leaves the corners empty so that the libraries are read once, and the
# later scripts of the step take them from here
set ::env(CORNERS) {WC BC}

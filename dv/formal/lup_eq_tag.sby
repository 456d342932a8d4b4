[tasks]
users4

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D LUP_USERS=4 -D LUP_WR_DATA_WIDTH=512 --top lup_eq_tag_as_is --top lup_eq_tag_idle lup_pkg.sv lup_eq.sv lup_eq_tag_pair.sv
proc
flatten -nocleanup
opt_dff -nodffe -nosdff
dffunmap
opt_clean

# cut every register into a shared present state and a compared next state
expose -dff -evert-dff lup_eq_tag_as_is lup_eq_tag_idle
miter -equiv -flatten -make_assert lup_eq_tag_as_is lup_eq_tag_idle lup_eq_tag_miter
hierarchy -top lup_eq_tag_miter
opt_merge
opt_clean
select -assert-none t:$dff t:$adff t:$mem*

[files]
build/formal/src/lup_pkg.sv
build/formal/src/lup_eq.sv
dv/formal/lup_eq_tag_pair.sv

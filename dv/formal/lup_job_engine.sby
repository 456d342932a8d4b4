[tasks]
order
hold
sequence
order16
sequence16

[options]
hold: mode prove
hold: depth 2
order: mode prove
order: depth 4
sequence: mode prove
sequence: depth 8
order16: mode prove
order16: depth 4
sequence16: mode prove
sequence16: depth 8

[engines]
hold: smtbmc yices
order: smtbmc yices
sequence: smtbmc boolector
order16: smtbmc yices
sequence16: smtbmc boolector

[script]
order: read_slang -D FORMAL -D PROVE_ORDER --top lup_job_engine lup_pkg.sv lup_job_engine_regs.sv lup_job_engine_check.sv lup_job_engine_stats.sv lup_job_engine_wdog.sv lup_job_engine_ring_addr.sv lup_job_engine_cpl.sv lup_job_engine_prior.sv lup_job_engine.sv lup_reset_props.sv lup_track_props.sv lup_job_engine_props.sv lup_job_engine_bind.sv
hold: read_slang -D FORMAL -D PROVE_HOLD --top lup_job_engine lup_pkg.sv lup_job_engine_regs.sv lup_job_engine_check.sv lup_job_engine_stats.sv lup_job_engine_wdog.sv lup_job_engine_ring_addr.sv lup_job_engine_cpl.sv lup_job_engine_prior.sv lup_job_engine.sv lup_reset_props.sv lup_track_props.sv lup_job_engine_props.sv lup_job_engine_bind.sv
sequence: read_slang -D FORMAL -D PROVE_SEQUENCE --top lup_job_engine lup_pkg.sv lup_job_engine_regs.sv lup_job_engine_check.sv lup_job_engine_stats.sv lup_job_engine_wdog.sv lup_job_engine_ring_addr.sv lup_job_engine_cpl.sv lup_job_engine_prior.sv lup_job_engine.sv lup_reset_props.sv lup_track_props.sv lup_job_engine_props.sv lup_job_engine_bind.sv
order16: read_slang -D FORMAL -D LUP_USERS=16 -D LUP_WR_DATA_WIDTH=512 -D PROVE_ORDER --top lup_job_engine lup_pkg.sv lup_job_engine_regs.sv lup_job_engine_check.sv lup_job_engine_stats.sv lup_job_engine_wdog.sv lup_job_engine_ring_addr.sv lup_job_engine_cpl.sv lup_job_engine_prior.sv lup_job_engine.sv lup_reset_props.sv lup_track_props.sv lup_job_engine_props.sv lup_job_engine_bind.sv
sequence16: read_slang -D FORMAL -D LUP_USERS=16 -D LUP_WR_DATA_WIDTH=512 -D PROVE_SEQUENCE --top lup_job_engine lup_pkg.sv lup_job_engine_regs.sv lup_job_engine_check.sv lup_job_engine_stats.sv lup_job_engine_wdog.sv lup_job_engine_ring_addr.sv lup_job_engine_cpl.sv lup_job_engine_prior.sv lup_job_engine.sv lup_reset_props.sv lup_track_props.sv lup_job_engine_props.sv lup_job_engine_bind.sv
prep -top lup_job_engine
flatten
delete -port lup_job_engine/o:*
opt_clean
memory_map
opt -fast -keepdc

[files]
build/formal/src/lup_pkg.sv
build/formal/src/lup_job_engine_regs.sv
build/formal/src/lup_job_engine_check.sv
build/formal/src/lup_job_engine_stats.sv
build/formal/src/lup_job_engine_wdog.sv
build/formal/src/lup_job_engine_ring_addr.sv
build/formal/src/lup_job_engine_cpl.sv
build/formal/src/lup_job_engine_prior.sv
build/formal/src/lup_job_engine.sv
dv/formal/lup_reset_props.sv
dv/formal/lup_track_props.sv
dv/formal/lup_job_engine_props.sv
dv/formal/lup_job_engine_bind.sv

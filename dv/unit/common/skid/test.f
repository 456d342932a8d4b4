+incdir+dv/unit/common
rtl/common/lup_skid.sv
dv/unit/common/skid/tb.sv

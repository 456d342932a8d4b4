rtl/common/lup_rst_sync.sv
dv/unit/common/rst_sync/tb.sv

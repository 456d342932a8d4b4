syn/lup_l16_defines.sv
rtl/lup_pkg.sv
rtl/units/lup_bpu_pkg.sv
rtl/common/lup_ram_sp.sv
rtl/common/lup_delay.sv
rtl/units/lup_bpu_feed.sv
syn/lup_bpu_feed_l16.sv

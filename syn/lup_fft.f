rtl/lup_pkg.sv
rtl/units/lup_fft_count.sv
rtl/units/lup_fft_stage.sv
rtl/units/lup_fft_lane.sv
rtl/units/lup_fft.sv

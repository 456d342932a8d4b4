+incdir+dv/unit/common
rtl/lup_pkg.sv
rtl/units/lup_fft_stage.sv
rtl/units/lup_fft_lane.sv
rtl/units/lup_fft_count.sv
rtl/units/lup_fft.sv
dv/tb/lup_dv_pkg.sv
dv/model/lup_model_pkg.sv
dv/unit/fft/tb.sv

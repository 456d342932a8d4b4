rtl/common/macros/fakeram7_64x256.sv
rtl/common/macros/fakeram7_256x256.sv

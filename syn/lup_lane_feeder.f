rtl/lup_pkg.sv
rtl/common/lup_fifo.sv
rtl/common/lup_delay.sv
rtl/common/lup_ram_sp.sv
rtl/units/lup_lane_feeder_load.sv
rtl/units/lup_lane_feeder_occupancy.sv
rtl/units/lup_lane_feeder_seq.sv
rtl/units/lup_lane_feeder_hseq.sv
rtl/units/lup_lane_feeder_staging.sv
rtl/units/lup_lane_feeder_turn.sv
rtl/units/lup_lane_feeder_prior.sv
rtl/units/lup_lane_feeder.sv

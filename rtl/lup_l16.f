+define+LUP_USERS=16
+define+LUP_WR_DATA_WIDTH=512
rtl/lup_pkg.sv
rtl/units/lup_bpu_tables_pkg.sv
rtl/units/lup_bpu_pkg.sv
rtl/units/lup_pic_tables_pkg.sv
rtl/units/lup_ipu_pkg.sv
rtl/common/lup_rst_sync.sv
rtl/common/lup_skid.sv
rtl/common/lup_fifo.sv
rtl/common/lup_ram_sp.sv
rtl/common/lup_delay.sv
rtl/units/lup_job_engine_check.sv
rtl/units/lup_job_engine_regs.sv
rtl/units/lup_job_engine_stats.sv
rtl/units/lup_job_engine_wdog.sv
rtl/units/lup_job_engine_ring_addr.sv
rtl/units/lup_job_engine_cpl.sv
rtl/units/lup_job_engine_prior.sv
rtl/units/lup_job_engine.sv
rtl/units/lup_rd_dma_credit.sv
rtl/units/lup_rd_dma_walk.sv
rtl/units/lup_rd_dma_hwalk.sv
rtl/units/lup_rd_dma_split.sv
rtl/units/lup_rd_dma_hstream.sv
rtl/units/lup_rd_dma.sv
rtl/units/lup_lane_feeder_load.sv
rtl/units/lup_lane_feeder_occupancy.sv
rtl/units/lup_lane_feeder_seq.sv
rtl/units/lup_lane_feeder_hseq.sv
rtl/units/lup_lane_feeder_staging.sv
rtl/units/lup_lane_feeder_turn.sv
rtl/units/lup_lane_feeder_prior.sv
rtl/units/lup_lane_feeder.sv
rtl/units/lup_bpu_buses.sv
rtl/units/lup_bpu_array.sv
rtl/units/lup_bpu_ctrl.sv
rtl/units/lup_bpu_pe_diag.sv
rtl/units/lup_bpu_pe_offdiag.sv
rtl/units/lup_bpu_rsqrt.sv
rtl/units/lup_bpu_feed.sv
rtl/units/lup_bpu.sv
rtl/units/lup_bias_engine.sv
rtl/units/lup_ipu_lane.sv
rtl/units/lup_ipu_store.sv
rtl/units/lup_ipu_ctrl.sv
rtl/units/lup_ipu.sv
rtl/units/lup_eq.sv
rtl/units/lup_pic_mapper.sv
rtl/units/lup_pic_lane.sv
rtl/units/lup_pic_walk.sv
rtl/units/lup_pic.sv
rtl/units/lup_llr_lane.sv
rtl/units/lup_llr_sinr.sv
rtl/units/lup_llr_soft.sv
rtl/units/lup_llr_queue.sv
rtl/units/lup_llr.sv
rtl/units/lup_wr_dma_offset.sv
rtl/units/lup_wr_dma_pack.sv
rtl/units/lup_wr_dma.sv
rtl/lup_top.sv
rtl/lup_l16.sv

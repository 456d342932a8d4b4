# Test list. Every test sets NAME.f (file list, from the repository root),
# NAME.top, NAME.seed, NAME.args (plusargs) and NAME.random (a module that
# starts from a random state, or empty). A test passes when the simulator
# exits 0 and its log holds the bench's own "TEST PASSED" line.
#
# KNOWN_ISSUES lists tests that are known to fail. They are run and
# reported, and they do not fail the test target.

TESTS :=
KNOWN_ISSUES :=

# common wrappers
TESTS += common_fifo_1
common_fifo_1.f := dv/unit/common/fifo/test.f
common_fifo_1.top := tb
common_fifo_1.seed := 1
common_fifo_1.args :=
common_fifo_1.random := lup_fifo

TESTS += common_fifo_2
common_fifo_2.f := dv/unit/common/fifo/test.f
common_fifo_2.top := tb
common_fifo_2.seed := 2
common_fifo_2.args :=
common_fifo_2.random :=

TESTS += common_skid_1
common_skid_1.f := dv/unit/common/skid/test.f
common_skid_1.top := tb
common_skid_1.seed := 1
common_skid_1.args :=
common_skid_1.random := lup_skid

TESTS += common_skid_2
common_skid_2.f := dv/unit/common/skid/test.f
common_skid_2.top := tb
common_skid_2.seed := 2
common_skid_2.args :=
common_skid_2.random :=

TESTS += common_ram_sp
common_ram_sp.f := dv/unit/common/ram_sp/test.f
common_ram_sp.top := tb
common_ram_sp.seed := 1
common_ram_sp.args :=
common_ram_sp.random :=

TESTS += common_rst_sync
common_rst_sync.f := dv/unit/common/rst_sync/test.f
common_rst_sync.top := tb
common_rst_sync.seed := 1
common_rst_sync.args :=
common_rst_sync.random := lup_rst_sync

# unit tests
TESTS += rd_dma_1
rd_dma_1.f := dv/unit/rd_dma/test.f
rd_dma_1.top := tb
rd_dma_1.seed := 1
rd_dma_1.args :=
rd_dma_1.random := lup_rd_dma

TESTS += rd_dma_2
rd_dma_2.f := dv/unit/rd_dma/test.f
rd_dma_2.top := tb
rd_dma_2.seed := 2
rd_dma_2.args :=
rd_dma_2.random :=

TESTS += rd_dma_l16
rd_dma_l16.f := dv/unit/rd_dma/test_l16.f
rd_dma_l16.top := tb_l16
rd_dma_l16.seed := 1
rd_dma_l16.args :=
rd_dma_l16.random := lup_rd_dma

TESTS += rd_dma_l16_2
rd_dma_l16_2.f := dv/unit/rd_dma/test_l16.f
rd_dma_l16_2.top := tb_l16
rd_dma_l16_2.seed := 2
rd_dma_l16_2.args := +irc_random
rd_dma_l16_2.random :=

TESTS += rd_dma_l16_irc_random
rd_dma_l16_irc_random.f := dv/unit/rd_dma/test_l16.f
rd_dma_l16_irc_random.top := tb_l16
rd_dma_l16_irc_random.seed := 1
rd_dma_l16_irc_random.args := +irc_random
rd_dma_l16_irc_random.random := lup_rd_dma

TESTS += rd_dma_exokay
rd_dma_exokay.f := dv/unit/rd_dma/test.f
rd_dma_exokay.top := tb
rd_dma_exokay.seed := 1
rd_dma_exokay.args := +exokay
rd_dma_exokay.random := lup_rd_dma

TESTS += rd_dma_l16_exokay
rd_dma_l16_exokay.f := dv/unit/rd_dma/test_l16.f
rd_dma_l16_exokay.top := tb_l16
rd_dma_l16_exokay.seed := 1
rd_dma_l16_exokay.args := +exokay
rd_dma_l16_exokay.random := lup_rd_dma

TESTS += rd_dma_soft
rd_dma_soft.f := dv/unit/rd_dma/test.f
rd_dma_soft.top := tb
rd_dma_soft.seed := 1
rd_dma_soft.args := +soft
rd_dma_soft.random :=

TESTS += rd_dma_l16_soft
rd_dma_l16_soft.f := dv/unit/rd_dma/test_l16.f
rd_dma_l16_soft.top := tb_l16
rd_dma_l16_soft.seed := 1
rd_dma_l16_soft.args := +soft
rd_dma_l16_soft.random :=

TESTS += lane_feeder_1
lane_feeder_1.f := dv/unit/lane_feeder/test.f
lane_feeder_1.top := tb
lane_feeder_1.seed := 1
lane_feeder_1.args :=
lane_feeder_1.random := lup_lane_feeder

TESTS += lane_feeder_2
lane_feeder_2.f := dv/unit/lane_feeder/test.f
lane_feeder_2.top := tb
lane_feeder_2.seed := 2
lane_feeder_2.args :=
lane_feeder_2.random :=

TESTS += lane_feeder_l16_1
lane_feeder_l16_1.f := dv/unit/lane_feeder/test_l16.f
lane_feeder_l16_1.top := tb_l16
lane_feeder_l16_1.seed := 1
lane_feeder_l16_1.args :=
lane_feeder_l16_1.random := lup_lane_feeder

TESTS += lane_feeder_l16_2
lane_feeder_l16_2.f := dv/unit/lane_feeder/test_l16.f
lane_feeder_l16_2.top := tb_l16
lane_feeder_l16_2.seed := 2
lane_feeder_l16_2.args :=
lane_feeder_l16_2.random :=

TESTS += lane_feeder_soft
lane_feeder_soft.f := dv/unit/lane_feeder/test.f
lane_feeder_soft.top := tb
lane_feeder_soft.seed := 1
lane_feeder_soft.args := +soft
lane_feeder_soft.random :=

TESTS += lane_feeder_l16_soft
lane_feeder_l16_soft.f := dv/unit/lane_feeder/test_l16.f
lane_feeder_l16_soft.top := tb_l16
lane_feeder_l16_soft.seed := 1
lane_feeder_l16_soft.args := +soft
lane_feeder_l16_soft.random :=

TESTS += wr_dma_1
wr_dma_1.f := dv/unit/wr_dma/test.f
wr_dma_1.top := tb
wr_dma_1.seed := 1
wr_dma_1.args := +seed=1
wr_dma_1.random := lup_wr_dma

TESTS += wr_dma_2
wr_dma_2.f := dv/unit/wr_dma/test.f
wr_dma_2.top := tb
wr_dma_2.seed := 2
wr_dma_2.args := +seed=2
wr_dma_2.random :=

TESTS += wr_dma_l16
wr_dma_l16.f := dv/unit/wr_dma/test_l16.f
wr_dma_l16.top := tb
wr_dma_l16.seed := 1
wr_dma_l16.args := +seed=1
wr_dma_l16.random := lup_wr_dma

TESTS += wr_dma_l16_2
wr_dma_l16_2.f := dv/unit/wr_dma/test_l16.f
wr_dma_l16_2.top := tb
wr_dma_l16_2.seed := 2
wr_dma_l16_2.args := +seed=2
wr_dma_l16_2.random :=

TESTS += wr_dma_hold
wr_dma_hold.f := dv/unit/wr_dma/test.f
wr_dma_hold.top := tb
wr_dma_hold.seed := 1
wr_dma_hold.args := +seed=1 +hold
wr_dma_hold.random := lup_wr_dma

TESTS += wr_dma_l16_hold
wr_dma_l16_hold.f := dv/unit/wr_dma/test_l16.f
wr_dma_l16_hold.top := tb
wr_dma_l16_hold.seed := 1
wr_dma_l16_hold.args := +seed=1 +hold
wr_dma_l16_hold.random := lup_wr_dma

TESTS += wr_dma_aw_waits_w
wr_dma_aw_waits_w.f := dv/unit/wr_dma/test.f
wr_dma_aw_waits_w.top := tb
wr_dma_aw_waits_w.seed := 1
wr_dma_aw_waits_w.args := +seed=1 +aw_waits_w
wr_dma_aw_waits_w.random := lup_wr_dma

TESTS += wr_dma_l16_aw_waits_w
wr_dma_l16_aw_waits_w.f := dv/unit/wr_dma/test_l16.f
wr_dma_l16_aw_waits_w.top := tb
wr_dma_l16_aw_waits_w.seed := 1
wr_dma_l16_aw_waits_w.args := +seed=1 +aw_waits_w
wr_dma_l16_aw_waits_w.random := lup_wr_dma

TESTS += job_engine_1
job_engine_1.f := dv/unit/job_engine/test.f
job_engine_1.top := tb
job_engine_1.seed := 1
job_engine_1.args :=
job_engine_1.random := lup_job_engine

TESTS += job_engine_2
job_engine_2.f := dv/unit/job_engine/test.f
job_engine_2.top := tb
job_engine_2.seed := 2
job_engine_2.args :=
job_engine_2.random :=

TESTS += job_engine_fr1
job_engine_fr1.f := dv/unit/job_engine/test_fr1.f
job_engine_fr1.top := tb_fr1
job_engine_fr1.seed := 3
job_engine_fr1.args :=
job_engine_fr1.random :=

TESTS += job_engine_l16
job_engine_l16.f := dv/unit/job_engine/test_l16.f
job_engine_l16.top := tb_l16
job_engine_l16.seed := 4
job_engine_l16.args :=
job_engine_l16.random := lup_job_engine

TESTS += job_engine_nosoft
job_engine_nosoft.f := dv/unit/job_engine/test_nosoft.f
job_engine_nosoft.top := tb_nosoft
job_engine_nosoft.seed := 5
job_engine_nosoft.args :=
job_engine_nosoft.random :=

TESTS += fft_1
fft_1.f := dv/unit/fft/test.f
fft_1.top := tb
fft_1.seed := 1
fft_1.args := +seed=1
fft_1.random := lup_fft

TESTS += llr_1
llr_1.f := dv/unit/llr/test.f
llr_1.top := tb
llr_1.seed := 1
llr_1.args := +seed=1
llr_1.random := lup_llr

TESTS += llr_l16
llr_l16.f := dv/unit/llr/test_l16.f
llr_l16.top := tb
llr_l16.seed := 1
llr_l16.args := +seed=1
llr_l16.random := lup_llr

TESTS += llr_l16_2
llr_l16_2.f := dv/unit/llr/test_l16.f
llr_l16_2.top := tb
llr_l16_2.seed := 2
llr_l16_2.args := +seed=2
llr_l16_2.random :=

TESTS += pic_mapper_1
pic_mapper_1.f := dv/unit/pic/test_mapper.f
pic_mapper_1.top := tb_mapper
pic_mapper_1.seed := 1
pic_mapper_1.args := +seed=1
pic_mapper_1.random := lup_pic_mapper

TESTS += pic_1
pic_1.f := dv/unit/pic/test.f
pic_1.top := tb
pic_1.seed := 1
pic_1.args := +seed=1
pic_1.random := lup_pic

TESTS += pic_l16
pic_l16.f := dv/unit/pic/test_l16.f
pic_l16.top := tb
pic_l16.seed := 1
pic_l16.args := +seed=1
pic_l16.random := lup_pic

TESTS += llr_sinr_1
llr_sinr_1.f := dv/unit/llr/test_sinr.f
llr_sinr_1.top := tb_sinr
llr_sinr_1.seed := 1
llr_sinr_1.args := +seed=1
llr_sinr_1.random := lup_llr_sinr

TESTS += llr_sinr_l16
llr_sinr_l16.f := dv/unit/llr/test_sinr_l16.f
llr_sinr_l16.top := tb_sinr
llr_sinr_l16.seed := 1
llr_sinr_l16.args := +seed=1
llr_sinr_l16.random := lup_llr_sinr

# reference model self-checks and the cross-check against the NumPy model
TESTS += model_fft model_bpu model_llr model_job model_cross
model_fft.f := dv/model/tests/test.f
model_fft.top := lup_model_fft_tb
model_fft.seed := 1
model_fft.args := +seed=1
model_fft.random :=
model_bpu.f := dv/model/tests/test.f
model_bpu.top := lup_model_bpu_tb
model_bpu.seed := 1
model_bpu.args := +seed=1
model_bpu.random :=
model_llr.f := dv/model/tests/test.f
model_llr.top := lup_model_llr_tb
model_llr.seed := 1
model_llr.args := +seed=1
model_llr.random :=
model_job.f := dv/model/tests/test.f
model_job.top := lup_model_job_tb
model_job.seed := 1
model_job.args := +seed=1
model_job.random :=
model_cross.f := dv/model/tests/test.f
model_cross.top := lup_model_cross_tb
model_cross.seed := 1
model_cross.args :=
model_cross.random :=

# the model's self-checks at the 16-layer build's user count
TESTS += model_bpu_l16 model_llr_l16 model_job_l16
model_bpu_l16.f := dv/model/tests/test_l16.f
model_bpu_l16.top := lup_model_bpu_tb
model_bpu_l16.seed := 1
model_bpu_l16.args := +seed=1
model_bpu_l16.random :=
model_llr_l16.f := dv/model/tests/test_l16.f
model_llr_l16.top := lup_model_llr_tb
model_llr_l16.seed := 1
model_llr_l16.args := +seed=1
model_llr_l16.random :=
model_job_l16.f := dv/model/tests/test_l16.f
model_job_l16.top := lup_model_job_tb
model_job_l16.seed := 1
model_job_l16.args := +seed=1
model_job_l16.random :=

# the SystemVerilog model against the NumPy model at 16 users
TESTS += model_cross_l16
model_cross_l16.f := dv/model/tests/test_l16.f
model_cross_l16.top := lup_model_cross_tb
model_cross_l16.seed := 1
model_cross_l16.args := +cases=dv/tests/cases/l16
model_cross_l16.random :=

# plant, descriptor writer and scoreboard over every user slot, the block stood in for
TESTS += bench_parts bench_parts_l16
bench_parts.f := dv/model/tests/bench_parts.f
bench_parts.top := lup_bench_parts_tb
bench_parts.seed := 1
bench_parts.args :=
bench_parts.random :=
bench_parts_l16.f := dv/model/tests/bench_parts_l16.f
bench_parts_l16.top := lup_bench_parts_tb
bench_parts_l16.seed := 1
bench_parts_l16.args :=
bench_parts_l16.random :=

# the top-level bench on the 16-layer build
TESTS += l16_e2e_small
l16_e2e_small.f := dv/tb/tb_l16.f
l16_e2e_small.top := tb
l16_e2e_small.seed := 1
l16_e2e_small.args := +test=e2e_small
l16_e2e_small.random :=

TESTS += l16_e2e_all_users
l16_e2e_all_users.f := dv/tb/tb_l16.f
l16_e2e_all_users.top := tb
l16_e2e_all_users.seed := 1
l16_e2e_all_users.args := +test=e2e_small +all_users
l16_e2e_all_users.random :=

# top-level tests of the 16-layer build

TESTS += l16_carrier
l16_carrier.f := dv/tb/tb_l16.f
l16_carrier.top := tb
l16_carrier.seed := 1
l16_carrier.args := +test=l16_carrier +timeout=1000000
l16_carrier.random := 

TESTS += l16_carrier_stride15
l16_carrier_stride15.f := dv/tb/tb_l16.f
l16_carrier_stride15.top := tb
l16_carrier_stride15.seed := 1
l16_carrier_stride15.args := +test=l16_carrier +stride=15 +timeout=1000000
l16_carrier_stride15.random := 

TESTS += l16_users
l16_users.f := dv/tb/tb_l16.f
l16_users.top := tb
l16_users.seed := 1
l16_users.args := +test=l16_users
l16_users.random := 

TESTS += l16_ring_4k
l16_ring_4k.f := dv/tb/tb_l16.f
l16_ring_4k.top := tb
l16_ring_4k.seed := 1
l16_ring_4k.args := +test=l16_ring_4k
l16_ring_4k.random := 

TESTS += l16_rank_deficient
l16_rank_deficient.f := dv/tb/tb_l16.f
l16_rank_deficient.top := tb
l16_rank_deficient.seed := 1
l16_rank_deficient.args := +test=l16_rank_deficient
l16_rank_deficient.random := 

TESTS += l16_one_rb
l16_one_rb.f := dv/tb/tb_l16.f
l16_one_rb.top := tb
l16_one_rb.seed := 1
l16_one_rb.args := +test=l16_one_rb
l16_one_rb.random := lup_top

TESTS += l16_read_error
l16_read_error.f := dv/tb/tb_l16.f
l16_read_error.top := tb
l16_read_error.seed := 1
l16_read_error.args := +test=read_error_prefetch
l16_read_error.random := lup_top

TESTS += l16_read_exokay
l16_read_exokay.f := dv/tb/tb_l16.f
l16_read_exokay.top := tb
l16_read_exokay.seed := 1
l16_read_exokay.args := +test=e2e_small +read_exokay_every=7
l16_read_exokay.random := lup_top

TESTS += l16_wr_backpressure_stride
l16_wr_backpressure_stride.f := dv/tb/tb_l16.f
l16_wr_backpressure_stride.top := tb
l16_wr_backpressure_stride.seed := 1
l16_wr_backpressure_stride.args := +test=stride_backpressure
l16_wr_backpressure_stride.random := lup_top

TESTS += l16_desc_errors
l16_desc_errors.f := dv/tb/tb_l16.f
l16_desc_errors.top := tb
l16_desc_errors.seed := 1
l16_desc_errors.args := +test=l16_desc_errors
l16_desc_errors.random := 

TESTS += l16_abort
l16_abort.f := dv/tb/tb_l16.f
l16_abort.top := tb
l16_abort.seed := 1
l16_abort.args := +test=abort_cpl
l16_abort.random := lup_top

TESTS += l16_abort_idle
l16_abort_idle.f := dv/tb/tb_l16.f
l16_abort_idle.top := tb
l16_abort_idle.seed := 1
l16_abort_idle.args := +test=abort_idle
l16_abort_idle.random := lup_top

TESTS += l16_cpl_error_fetch
l16_cpl_error_fetch.f := dv/tb/tb_l16.f
l16_cpl_error_fetch.top := tb
l16_cpl_error_fetch.seed := 1
l16_cpl_error_fetch.args := +test=cpl_error_fetch
l16_cpl_error_fetch.random := lup_top

TESTS += l16_wdog
l16_wdog.f := dv/tb/tb_l16.f
l16_wdog.top := tb
l16_wdog.seed := 1
l16_wdog.args := +test=wdog_limits
l16_wdog.random := lup_top

TESTS += l16_read_write_errors
l16_read_write_errors.f := dv/tb/tb_l16.f
l16_read_write_errors.top := tb
l16_read_write_errors.seed := 1
l16_read_write_errors.args := +test=l16_read_write_errors
l16_read_write_errors.random := 

TESTS += l16_regs
l16_regs.f := dv/tb/tb_l16.f
l16_regs.top := tb
l16_regs.seed := 1
l16_regs.args := +test=l16_regs
l16_regs.random := 

TESTS += l16_reset_traffic
l16_reset_traffic.f := dv/tb/tb_l16.f
l16_reset_traffic.top := tb
l16_reset_traffic.seed := 1
l16_reset_traffic.args := +test=reset_sweep
l16_reset_traffic.random := lup_top

TESTS += l16_cpl_backpressure
l16_cpl_backpressure.f := dv/tb/tb_l16.f
l16_cpl_backpressure.top := tb
l16_cpl_backpressure.seed := 1
l16_cpl_backpressure.args := +test=cpl_backpressure
l16_cpl_backpressure.random :=

TESTS += l16_reset_bursts
l16_reset_bursts.f := dv/tb/tb_l16.f
l16_reset_bursts.top := tb
l16_reset_bursts.seed := 1
l16_reset_bursts.args := +test=reset_traffic
l16_reset_bursts.random :=

# nonzero gating thresholds, which the 16-layer build ignores
TESTS += l16_gating
l16_gating.f := dv/tb/tb_l16.f
l16_gating.top := tb
l16_gating.seed := 1
l16_gating.args := +test=gating
l16_gating.random :=

# constrained-random jobs of the 16-layer build; seeds 3 and 7 carry a job of
# 3,300 subcarriers and reset block and memory under traffic

TESTS += l16_random_1
l16_random_1.f := dv/tb/tb_l16.f
l16_random_1.top := tb
l16_random_1.seed := 1
l16_random_1.args := +test=random
l16_random_1.random :=

TESTS += l16_random_2
l16_random_2.f := dv/tb/tb_l16.f
l16_random_2.top := tb
l16_random_2.seed := 2
l16_random_2.args := +test=random
l16_random_2.random :=

TESTS += l16_random_3
l16_random_3.f := dv/tb/tb_l16.f
l16_random_3.top := tb
l16_random_3.seed := 3
l16_random_3.args := +test=random +wide_job +reset_in_traffic
l16_random_3.random :=

TESTS += l16_random_4
l16_random_4.f := dv/tb/tb_l16.f
l16_random_4.top := tb
l16_random_4.seed := 4
l16_random_4.args := +test=random
l16_random_4.random :=

TESTS += l16_random_5
l16_random_5.f := dv/tb/tb_l16.f
l16_random_5.top := tb
l16_random_5.seed := 5
l16_random_5.args := +test=random
l16_random_5.random :=

TESTS += l16_random_6
l16_random_6.f := dv/tb/tb_l16.f
l16_random_6.top := tb
l16_random_6.seed := 6
l16_random_6.args := +test=random
l16_random_6.random :=

TESTS += l16_random_7
l16_random_7.f := dv/tb/tb_l16.f
l16_random_7.top := tb
l16_random_7.seed := 7
l16_random_7.args := +test=random +wide_job +reset_in_traffic
l16_random_7.random :=

TESTS += l16_random_8
l16_random_8.f := dv/tb/tb_l16.f
l16_random_8.top := tb
l16_random_8.seed := 8
l16_random_8.args := +test=random
l16_random_8.random :=

TESTS += bpu_1
bpu_1.f := dv/unit/bpu/test.f
bpu_1.top := tb
bpu_1.seed := 1
bpu_1.args := +seed=1
bpu_1.random := lup_bpu

# the 136-PE unit of the 16-layer build, H frames on the matrix port
TESTS += bpu_l16
bpu_l16.f := dv/unit/bpu/test_l16.f
bpu_l16.top := tb
bpu_l16.seed := 1
bpu_l16.args := +seed=1
bpu_l16.random := lup_bpu

# interpolator and equalizer against the reference model
TESTS += ipu_1
ipu_1.f := dv/unit/ipu/test.f
ipu_1.top := tb
ipu_1.seed := 1
ipu_1.args := +seed=1
ipu_1.random := lup_ipu

TESTS += ipu_2
ipu_2.f := dv/unit/ipu/test.f
ipu_2.top := tb
ipu_2.seed := 2
ipu_2.args := +seed=2
ipu_2.random :=

TESTS += ipu_l16
ipu_l16.f := dv/unit/ipu/test_l16.f
ipu_l16.top := tb
ipu_l16.seed := 1
ipu_l16.args := +seed=1
ipu_l16.random := lup_ipu

TESTS += eq_1
eq_1.f := dv/unit/eq/test.f
eq_1.top := tb
eq_1.seed := 1
eq_1.args := +seed=1
eq_1.random := lup_eq

TESTS += eq_2
eq_2.f := dv/unit/eq/test.f
eq_2.top := tb
eq_2.seed := 2
eq_2.args := +seed=2
eq_2.random :=

TESTS += eq_l16
eq_l16.f := dv/unit/eq/test_l16.f
eq_l16.top := tb
eq_l16.seed := 1
eq_l16.args := +seed=1
eq_l16.random := lup_eq

# formal property wrappers, run in the simulator
TESTS += formal_fifo_1
formal_fifo_1.f := dv/formal/lup_fifo_sim.f
formal_fifo_1.top := tb
formal_fifo_1.seed := 1
formal_fifo_1.args :=
formal_fifo_1.random := lup_fifo

TESTS += formal_fifo_2
formal_fifo_2.f := dv/formal/lup_fifo_sim.f
formal_fifo_2.top := tb
formal_fifo_2.seed := 2
formal_fifo_2.args :=
formal_fifo_2.random :=

TESTS += formal_ipu_1
formal_ipu_1.f := dv/formal/lup_ipu_sim.f
formal_ipu_1.top := tb
formal_ipu_1.seed := 1
formal_ipu_1.args :=
formal_ipu_1.random := lup_ipu

TESTS += formal_ipu_2
formal_ipu_2.f := dv/formal/lup_ipu_sim.f
formal_ipu_2.top := tb
formal_ipu_2.seed := 2
formal_ipu_2.args :=
formal_ipu_2.random :=

# top-level tests, FR2 build
TESTS += top_e2e_small
top_e2e_small.f := dv/tb/tb_fr2.f
top_e2e_small.top := tb
top_e2e_small.seed := 1
top_e2e_small.args := +test=e2e_small
top_e2e_small.random := 

TESTS += top_beamspace_small
top_beamspace_small.f := dv/tb/tb_fr2.f
top_beamspace_small.top := tb
top_beamspace_small.seed := 1
top_beamspace_small.args := +test=beamspace_small
top_beamspace_small.random := 

TESTS += top_stride15_idle
top_stride15_idle.f := dv/tb/tb_fr2.f
top_stride15_idle.top := tb
top_stride15_idle.seed := 1
top_stride15_idle.args := +test=stride15_idle
top_stride15_idle.random := 

TESTS += top_two_jobs
top_two_jobs.f := dv/tb/tb_fr2.f
top_two_jobs.top := tb
top_two_jobs.seed := 1
top_two_jobs.args := +test=two_jobs
top_two_jobs.random := lup_top

TESTS += top_one_rb
top_one_rb.f := dv/tb/tb_fr2.f
top_one_rb.top := tb
top_one_rb.seed := 1
top_one_rb.args := +test=one_rb
top_one_rb.random := lup_top

TESTS += top_gating
top_gating.f := dv/tb/tb_fr2.f
top_gating.top := tb
top_gating.seed := 1
top_gating.args := +test=gating
top_gating.random := 

TESTS += top_rank_deficient
top_rank_deficient.f := dv/tb/tb_fr2.f
top_rank_deficient.top := tb
top_rank_deficient.seed := 1
top_rank_deficient.args := +test=rank_deficient
top_rank_deficient.random := 

TESTS += top_desc_errors
top_desc_errors.f := dv/tb/tb_fr2.f
top_desc_errors.top := tb
top_desc_errors.seed := 1
top_desc_errors.args := +test=desc_errors
top_desc_errors.random := 

TESTS += top_read_error
top_read_error.f := dv/tb/tb_fr2.f
top_read_error.top := tb
top_read_error.seed := 1
top_read_error.args := +test=read_error
top_read_error.random := 

TESTS += top_read_exokay
top_read_exokay.f := dv/tb/tb_fr2.f
top_read_exokay.top := tb
top_read_exokay.seed := 1
top_read_exokay.args := +test=e2e_small +read_exokay_every=7
top_read_exokay.random := 

TESTS += top_write_error
top_write_error.f := dv/tb/tb_fr2.f
top_write_error.top := tb
top_write_error.seed := 1
top_write_error.args := +test=write_error
top_write_error.random := 

TESTS += top_abort
top_abort.f := dv/tb/tb_fr2.f
top_abort.top := tb
top_abort.seed := 1
top_abort.args := +test=abort
top_abort.random := 

TESTS += top_reset_traffic
top_reset_traffic.f := dv/tb/tb_fr2.f
top_reset_traffic.top := tb
top_reset_traffic.seed := 1
top_reset_traffic.args := +test=reset_traffic
top_reset_traffic.random := 

TESTS += top_cq_full
top_cq_full.f := dv/tb/tb_fr2.f
top_cq_full.top := tb
top_cq_full.seed := 1
top_cq_full.args := +test=cq_full
top_cq_full.random := 

TESTS += top_wdog_stall
top_wdog_stall.f := dv/tb/tb_fr2.f
top_wdog_stall.top := tb
top_wdog_stall.seed := 1
top_wdog_stall.args := +test=wdog_stall
top_wdog_stall.random := 

TESTS += top_regs
top_regs.f := dv/tb/tb_fr2.f
top_regs.top := tb
top_regs.seed := 1
top_regs.args := +test=regs
top_regs.random := 

TESTS += top_fr2_carrier
top_fr2_carrier.f := dv/tb/tb_fr2.f
top_fr2_carrier.top := tb
top_fr2_carrier.seed := 1
top_fr2_carrier.args := +test=fr2_carrier
top_fr2_carrier.random := 

# top-level tests, FR1 build
TESTS += fr1_e2e_small
fr1_e2e_small.f := dv/tb/tb_fr1.f
fr1_e2e_small.top := tb
fr1_e2e_small.seed := 1
fr1_e2e_small.args := +test=e2e_small
fr1_e2e_small.random := 

TESTS += fr1_one_rb
fr1_one_rb.f := dv/tb/tb_fr1.f
fr1_one_rb.top := tb
fr1_one_rb.seed := 1
fr1_one_rb.args := +test=one_rb
fr1_one_rb.random := 

TESTS += fr1_stride15_idle
fr1_stride15_idle.f := dv/tb/tb_fr1.f
fr1_stride15_idle.top := tb
fr1_stride15_idle.seed := 1
fr1_stride15_idle.args := +test=stride15_idle
fr1_stride15_idle.random := 

TESTS += fr1_gating
fr1_gating.f := dv/tb/tb_fr1.f
fr1_gating.top := tb
fr1_gating.seed := 1
fr1_gating.args := +test=gating
fr1_gating.random := 

TESTS += fr1_desc_errors
fr1_desc_errors.f := dv/tb/tb_fr1.f
fr1_desc_errors.top := tb
fr1_desc_errors.seed := 1
fr1_desc_errors.args := +test=desc_errors
fr1_desc_errors.random := 

TESTS += fr1_carrier
fr1_carrier.f := dv/tb/tb_fr1.f
fr1_carrier.top := tb
fr1_carrier.seed := 1
fr1_carrier.args := +test=fr1_carrier
fr1_carrier.random := 

TESTS += top_fr2_carrier_beamspace
top_fr2_carrier_beamspace.f := dv/tb/tb_fr2.f
top_fr2_carrier_beamspace.top := tb
top_fr2_carrier_beamspace.seed := 1
top_fr2_carrier_beamspace.args := +test=fr2_carrier +mode=1
top_fr2_carrier_beamspace.random :=


TESTS += formal_wr_dma_1
formal_wr_dma_1.f := dv/formal/lup_wr_dma_sim.f
formal_wr_dma_1.top := tb
formal_wr_dma_1.seed := 1
formal_wr_dma_1.args :=
formal_wr_dma_1.random := lup_wr_dma

TESTS += formal_wr_dma_2
formal_wr_dma_2.f := dv/formal/lup_wr_dma_sim.f
formal_wr_dma_2.top := tb
formal_wr_dma_2.seed := 2
formal_wr_dma_2.args :=
formal_wr_dma_2.random :=

TESTS += formal_lane_feeder_1
formal_lane_feeder_1.f := dv/formal/lup_lane_feeder_sim.f
formal_lane_feeder_1.top := tb
formal_lane_feeder_1.seed := 1
formal_lane_feeder_1.args :=
formal_lane_feeder_1.random := lup_lane_feeder

TESTS += formal_lane_feeder_2
formal_lane_feeder_2.f := dv/formal/lup_lane_feeder_sim.f
formal_lane_feeder_2.top := tb
formal_lane_feeder_2.seed := 2
formal_lane_feeder_2.args :=
formal_lane_feeder_2.random :=

TESTS += formal_lane_feeder_hseq
formal_lane_feeder_hseq.f := dv/formal/lup_lane_feeder_hseq_sim.f
formal_lane_feeder_hseq.top := tb_l16
formal_lane_feeder_hseq.seed := 3
formal_lane_feeder_hseq.args :=
formal_lane_feeder_hseq.random :=

TESTS += formal_lane_feeder_hseq8
formal_lane_feeder_hseq8.f := dv/formal/lup_lane_feeder_hseq8_sim.f
formal_lane_feeder_hseq8.top := tb
formal_lane_feeder_hseq8.seed := 3
formal_lane_feeder_hseq8.args :=
formal_lane_feeder_hseq8.random :=

TESTS += formal_job_engine_1
formal_job_engine_1.f := dv/formal/lup_job_engine_sim.f
formal_job_engine_1.top := tb
formal_job_engine_1.seed := 1
formal_job_engine_1.args :=
formal_job_engine_1.random := lup_job_engine

TESTS += formal_job_engine_2
formal_job_engine_2.f := dv/formal/lup_job_engine_sim.f
formal_job_engine_2.top := tb
formal_job_engine_2.seed := 2
formal_job_engine_2.args :=
formal_job_engine_2.random :=

TESTS += formal_rd_dma_1
formal_rd_dma_1.f := dv/formal/lup_rd_dma_sim.f
formal_rd_dma_1.top := tb
formal_rd_dma_1.seed := 1
formal_rd_dma_1.args :=
formal_rd_dma_1.random := lup_rd_dma

TESTS += formal_rd_dma_2
formal_rd_dma_2.f := dv/formal/lup_rd_dma_sim.f
formal_rd_dma_2.top := tb
formal_rd_dma_2.seed := 2
formal_rd_dma_2.args :=
formal_rd_dma_2.random :=

TESTS += formal_rd_dma_l16_1
formal_rd_dma_l16_1.f := dv/formal/lup_rd_dma_l16_sim.f
formal_rd_dma_l16_1.top := tb_l16
formal_rd_dma_l16_1.seed := 1
formal_rd_dma_l16_1.args :=
formal_rd_dma_l16_1.random := lup_rd_dma

TESTS += formal_rd_dma_l16_2
formal_rd_dma_l16_2.f := dv/formal/lup_rd_dma_l16_sim.f
formal_rd_dma_l16_2.top := tb_l16
formal_rd_dma_l16_2.seed := 2
formal_rd_dma_l16_2.args :=
formal_rd_dma_l16_2.random :=

TESTS += formal_llr_queue_1
formal_llr_queue_1.f := dv/formal/lup_llr_queue_sim.f
formal_llr_queue_1.top := tb
formal_llr_queue_1.seed := 1
formal_llr_queue_1.args := +seed=1
formal_llr_queue_1.random := lup_llr

TESTS += formal_llr_queue_l16_1
formal_llr_queue_l16_1.f := dv/formal/lup_llr_queue_l16_sim.f
formal_llr_queue_l16_1.top := tb
formal_llr_queue_l16_1.seed := 1
formal_llr_queue_l16_1.args := +seed=1
formal_llr_queue_l16_1.random := lup_llr

TESTS += formal_llr_queue_l16_2
formal_llr_queue_l16_2.f := dv/formal/lup_llr_queue_l16_sim.f
formal_llr_queue_l16_2.top := tb
formal_llr_queue_l16_2.seed := 2
formal_llr_queue_l16_2.args := +seed=2
formal_llr_queue_l16_2.random :=

TESTS += formal_lane_feeder_hring_l16_1
formal_lane_feeder_hring_l16_1.f := dv/formal/lup_lane_feeder_hring_sim.f
formal_lane_feeder_hring_l16_1.top := tb_l16
formal_lane_feeder_hring_l16_1.seed := 1
formal_lane_feeder_hring_l16_1.args :=
formal_lane_feeder_hring_l16_1.random := lup_lane_feeder

TESTS += formal_lane_feeder_hring_l16_2
formal_lane_feeder_hring_l16_2.f := dv/formal/lup_lane_feeder_hring_sim.f
formal_lane_feeder_hring_l16_2.top := tb_l16
formal_lane_feeder_hring_l16_2.seed := 2
formal_lane_feeder_hring_l16_2.args :=
formal_lane_feeder_hring_l16_2.random :=

TESTS += formal_lane_feeder_hring_1
formal_lane_feeder_hring_1.f := dv/formal/lup_lane_feeder_hring8_sim.f
formal_lane_feeder_hring_1.top := tb
formal_lane_feeder_hring_1.seed := 1
formal_lane_feeder_hring_1.args :=
formal_lane_feeder_hring_1.random := lup_lane_feeder

TESTS += formal_lane_feeder_hring_2
formal_lane_feeder_hring_2.f := dv/formal/lup_lane_feeder_hring8_sim.f
formal_lane_feeder_hring_2.top := tb
formal_lane_feeder_hring_2.seed := 2
formal_lane_feeder_hring_2.args :=
formal_lane_feeder_hring_2.random :=

# top-level race, reset and error tests

TESTS += top_reset_sweep
top_reset_sweep.f := dv/tb/tb_fr2.f
top_reset_sweep.top := tb
top_reset_sweep.seed := 1
top_reset_sweep.args := +test=reset_sweep
top_reset_sweep.random := lup_top

TESTS += top_w1c_race
top_w1c_race.f := dv/tb/tb_fr2.f
top_w1c_race.top := tb
top_w1c_race.seed := 1
top_w1c_race.args := +test=w1c_race
top_w1c_race.random := lup_top

TESTS += top_ring_full
top_ring_full.f := dv/tb/tb_fr2.f
top_ring_full.top := tb
top_ring_full.seed := 1
top_ring_full.args := +test=ring_full
top_ring_full.random := lup_top

TESTS += top_abort_idle
top_abort_idle.f := dv/tb/tb_fr2.f
top_abort_idle.top := tb
top_abort_idle.seed := 1
top_abort_idle.args := +test=abort_idle
top_abort_idle.random := lup_top

TESTS += top_abort_cpl
top_abort_cpl.f := dv/tb/tb_fr2.f
top_abort_cpl.top := tb
top_abort_cpl.seed := 1
top_abort_cpl.args := +test=abort_cpl
top_abort_cpl.random := lup_top

TESTS += top_cpl_write_error
top_cpl_write_error.f := dv/tb/tb_fr2.f
top_cpl_write_error.top := tb
top_cpl_write_error.seed := 1
top_cpl_write_error.args := +test=cpl_write_error
top_cpl_write_error.random := lup_top

TESTS += top_cpl_error_fetch
top_cpl_error_fetch.f := dv/tb/tb_fr2.f
top_cpl_error_fetch.top := tb
top_cpl_error_fetch.seed := 1
top_cpl_error_fetch.args := +test=cpl_error_fetch
top_cpl_error_fetch.random := lup_top

TESTS += top_desc_read_error
top_desc_read_error.f := dv/tb/tb_fr2.f
top_desc_read_error.top := tb
top_desc_read_error.seed := 1
top_desc_read_error.args := +test=desc_read_error
top_desc_read_error.random := lup_top

TESTS += top_wdog_limits
top_wdog_limits.f := dv/tb/tb_fr2.f
top_wdog_limits.top := tb
top_wdog_limits.seed := 1
top_wdog_limits.args := +test=wdog_limits
top_wdog_limits.random := lup_top

TESTS += top_stride_backpressure
top_stride_backpressure.f := dv/tb/tb_fr2.f
top_stride_backpressure.top := tb
top_stride_backpressure.seed := 1
top_stride_backpressure.args := +test=stride_backpressure
top_stride_backpressure.random := lup_top

TESTS += top_read_error_prefetch
top_read_error_prefetch.f := dv/tb/tb_fr2.f
top_read_error_prefetch.top := tb
top_read_error_prefetch.seed := 1
top_read_error_prefetch.args := +test=read_error_prefetch
top_read_error_prefetch.random := lup_top

TESTS += top_fft_full_scale
top_fft_full_scale.f := dv/tb/tb_fr2.f
top_fft_full_scale.top := tb
top_fft_full_scale.seed := 1
top_fft_full_scale.args := +test=fft_full_scale
top_fft_full_scale.random := lup_top

TESTS += top_llr_overlap_jobs
top_llr_overlap_jobs.f := dv/tb/tb_fr2.f
top_llr_overlap_jobs.top := tb
top_llr_overlap_jobs.seed := 1
top_llr_overlap_jobs.args := +test=llr_overlap_jobs
top_llr_overlap_jobs.random := lup_top

TESTS += top_desc_bounds
top_desc_bounds.f := dv/tb/tb_fr2.f
top_desc_bounds.top := tb
top_desc_bounds.seed := 1
top_desc_bounds.args := +test=desc_bounds
top_desc_bounds.random := lup_top

TESTS += top_write_error_all
top_write_error_all.f := dv/tb/tb_fr2.f
top_write_error_all.top := tb
top_write_error_all.seed := 1
top_write_error_all.args := +test=write_error_all
top_write_error_all.random := lup_top

TESTS += top_regs_running
top_regs_running.f := dv/tb/tb_fr2.f
top_regs_running.top := tb
top_regs_running.seed := 1
top_regs_running.args := +test=regs_running
top_regs_running.random := lup_top

TESTS += fr1_reset_sweep
fr1_reset_sweep.f := dv/tb/tb_fr1.f
fr1_reset_sweep.top := tb
fr1_reset_sweep.seed := 1
fr1_reset_sweep.args := +test=reset_sweep
fr1_reset_sweep.random := lup_top

TESTS += fr1_w1c_race
fr1_w1c_race.f := dv/tb/tb_fr1.f
fr1_w1c_race.top := tb
fr1_w1c_race.seed := 1
fr1_w1c_race.args := +test=w1c_race
fr1_w1c_race.random := lup_top

TESTS += fr1_abort_cpl
fr1_abort_cpl.f := dv/tb/tb_fr1.f
fr1_abort_cpl.top := tb
fr1_abort_cpl.seed := 1
fr1_abort_cpl.args := +test=abort_cpl
fr1_abort_cpl.random := lup_top

TESTS += fr1_desc_bounds
fr1_desc_bounds.f := dv/tb/tb_fr1.f
fr1_desc_bounds.top := tb
fr1_desc_bounds.seed := 1
fr1_desc_bounds.args := +test=desc_bounds
fr1_desc_bounds.random := lup_top

TESTS += fr1_stride_backpressure
fr1_stride_backpressure.f := dv/tb/tb_fr1.f
fr1_stride_backpressure.top := tb
fr1_stride_backpressure.seed := 1
fr1_stride_backpressure.args := +test=stride_backpressure
fr1_stride_backpressure.random := lup_top

TESTS += fr1_wdog_limits
fr1_wdog_limits.f := dv/tb/tb_fr1.f
fr1_wdog_limits.top := tb
fr1_wdog_limits.seed := 1
fr1_wdog_limits.args := +test=wdog_limits
fr1_wdog_limits.random := lup_top

TESTS += fr1_ring_full
fr1_ring_full.f := dv/tb/tb_fr1.f
fr1_ring_full.top := tb
fr1_ring_full.seed := 1
fr1_ring_full.args := +test=ring_full
fr1_ring_full.random := lup_top

TESTS += fr1_abort_idle
fr1_abort_idle.f := dv/tb/tb_fr1.f
fr1_abort_idle.top := tb
fr1_abort_idle.seed := 1
fr1_abort_idle.args := +test=abort_idle
fr1_abort_idle.random := lup_top

TESTS += fr1_cpl_write_error
fr1_cpl_write_error.f := dv/tb/tb_fr1.f
fr1_cpl_write_error.top := tb
fr1_cpl_write_error.seed := 1
fr1_cpl_write_error.args := +test=cpl_write_error
fr1_cpl_write_error.random := lup_top

TESTS += fr1_cpl_error_fetch
fr1_cpl_error_fetch.f := dv/tb/tb_fr1.f
fr1_cpl_error_fetch.top := tb
fr1_cpl_error_fetch.seed := 1
fr1_cpl_error_fetch.args := +test=cpl_error_fetch
fr1_cpl_error_fetch.random := lup_top

TESTS += fr1_desc_read_error
fr1_desc_read_error.f := dv/tb/tb_fr1.f
fr1_desc_read_error.top := tb
fr1_desc_read_error.seed := 1
fr1_desc_read_error.args := +test=desc_read_error
fr1_desc_read_error.random := lup_top

TESTS += fr1_regs_running
fr1_regs_running.f := dv/tb/tb_fr1.f
fr1_regs_running.top := tb
fr1_regs_running.seed := 1
fr1_regs_running.args := +test=regs_running
fr1_regs_running.random := lup_top

# constrained-random jobs, one seed each; seeds 9 and 10 of each build carry a job of
# 3,300 subcarriers and reset block and memory under traffic

TESTS += top_fr2_random_1
top_fr2_random_1.f := dv/tb/tb_fr2.f
top_fr2_random_1.top := tb
top_fr2_random_1.seed := 1
top_fr2_random_1.args := +test=random
top_fr2_random_1.random :=

TESTS += top_fr2_random_2
top_fr2_random_2.f := dv/tb/tb_fr2.f
top_fr2_random_2.top := tb
top_fr2_random_2.seed := 2
top_fr2_random_2.args := +test=random
top_fr2_random_2.random :=

TESTS += top_fr2_random_3
top_fr2_random_3.f := dv/tb/tb_fr2.f
top_fr2_random_3.top := tb
top_fr2_random_3.seed := 3
top_fr2_random_3.args := +test=random
top_fr2_random_3.random :=

TESTS += top_fr2_random_4
top_fr2_random_4.f := dv/tb/tb_fr2.f
top_fr2_random_4.top := tb
top_fr2_random_4.seed := 4
top_fr2_random_4.args := +test=random
top_fr2_random_4.random :=

TESTS += top_fr2_random_5
top_fr2_random_5.f := dv/tb/tb_fr2.f
top_fr2_random_5.top := tb
top_fr2_random_5.seed := 5
top_fr2_random_5.args := +test=random
top_fr2_random_5.random :=

TESTS += top_fr2_random_6
top_fr2_random_6.f := dv/tb/tb_fr2.f
top_fr2_random_6.top := tb
top_fr2_random_6.seed := 6
top_fr2_random_6.args := +test=random
top_fr2_random_6.random :=

TESTS += top_fr2_random_7
top_fr2_random_7.f := dv/tb/tb_fr2.f
top_fr2_random_7.top := tb
top_fr2_random_7.seed := 7
top_fr2_random_7.args := +test=random
top_fr2_random_7.random :=

TESTS += top_fr2_random_8
top_fr2_random_8.f := dv/tb/tb_fr2.f
top_fr2_random_8.top := tb
top_fr2_random_8.seed := 8
top_fr2_random_8.args := +test=random
top_fr2_random_8.random :=

TESTS += top_fr2_random_9
top_fr2_random_9.f := dv/tb/tb_fr2.f
top_fr2_random_9.top := tb
top_fr2_random_9.seed := 9
top_fr2_random_9.args := +test=random +wide_job +reset_in_traffic
top_fr2_random_9.random :=

TESTS += top_fr2_random_10
top_fr2_random_10.f := dv/tb/tb_fr2.f
top_fr2_random_10.top := tb
top_fr2_random_10.seed := 10
top_fr2_random_10.args := +test=random +wide_job +reset_in_traffic
top_fr2_random_10.random :=

TESTS += fr1_random_1
fr1_random_1.f := dv/tb/tb_fr1.f
fr1_random_1.top := tb
fr1_random_1.seed := 1
fr1_random_1.args := +test=random
fr1_random_1.random :=

TESTS += fr1_random_2
fr1_random_2.f := dv/tb/tb_fr1.f
fr1_random_2.top := tb
fr1_random_2.seed := 2
fr1_random_2.args := +test=random
fr1_random_2.random :=

TESTS += fr1_random_3
fr1_random_3.f := dv/tb/tb_fr1.f
fr1_random_3.top := tb
fr1_random_3.seed := 3
fr1_random_3.args := +test=random
fr1_random_3.random :=

TESTS += fr1_random_4
fr1_random_4.f := dv/tb/tb_fr1.f
fr1_random_4.top := tb
fr1_random_4.seed := 4
fr1_random_4.args := +test=random
fr1_random_4.random :=

TESTS += fr1_random_5
fr1_random_5.f := dv/tb/tb_fr1.f
fr1_random_5.top := tb
fr1_random_5.seed := 5
fr1_random_5.args := +test=random
fr1_random_5.random :=

TESTS += fr1_random_6
fr1_random_6.f := dv/tb/tb_fr1.f
fr1_random_6.top := tb
fr1_random_6.seed := 6
fr1_random_6.args := +test=random
fr1_random_6.random :=

TESTS += fr1_random_7
fr1_random_7.f := dv/tb/tb_fr1.f
fr1_random_7.top := tb
fr1_random_7.seed := 7
fr1_random_7.args := +test=random
fr1_random_7.random :=

TESTS += fr1_random_8
fr1_random_8.f := dv/tb/tb_fr1.f
fr1_random_8.top := tb
fr1_random_8.seed := 8
fr1_random_8.args := +test=random
fr1_random_8.random :=

TESTS += fr1_random_9
fr1_random_9.f := dv/tb/tb_fr1.f
fr1_random_9.top := tb
fr1_random_9.seed := 9
fr1_random_9.args := +test=random +wide_job +reset_in_traffic
fr1_random_9.random :=

TESTS += fr1_random_10
fr1_random_10.f := dv/tb/tb_fr1.f
fr1_random_10.top := tb
fr1_random_10.seed := 10
fr1_random_10.args := +test=random +wide_job +reset_in_traffic
fr1_random_10.random :=

# handover between back-to-back jobs

TESTS += top_overlap_halves
top_overlap_halves.f := dv/tb/tb_fr2.f
top_overlap_halves.top := tb
top_overlap_halves.seed := 1
top_overlap_halves.args := +test=overlap_halves
top_overlap_halves.random := lup_top

TESTS += top_cpl_backpressure
top_cpl_backpressure.f := dv/tb/tb_fr2.f
top_cpl_backpressure.top := tb
top_cpl_backpressure.seed := 1
top_cpl_backpressure.args := +test=cpl_backpressure
top_cpl_backpressure.random := lup_top

TESTS += top_aw_waits_w
top_aw_waits_w.f := dv/tb/tb_fr2.f
top_aw_waits_w.top := tb
top_aw_waits_w.seed := 1
top_aw_waits_w.args := +test=aw_waits_w +timeout=60000
top_aw_waits_w.random := lup_top

TESTS += l16_aw_waits_w
l16_aw_waits_w.f := dv/tb/tb_l16.f
l16_aw_waits_w.top := tb
l16_aw_waits_w.seed := 1
l16_aw_waits_w.args := +test=aw_waits_w +timeout=60000
l16_aw_waits_w.random :=

TESTS += fr1_overlap_halves
fr1_overlap_halves.f := dv/tb/tb_fr1.f
fr1_overlap_halves.top := tb
fr1_overlap_halves.seed := 1
fr1_overlap_halves.args := +test=overlap_halves
fr1_overlap_halves.random := lup_top

TESTS += fr1_cpl_backpressure
fr1_cpl_backpressure.f := dv/tb/tb_fr1.f
fr1_cpl_backpressure.top := tb
fr1_cpl_backpressure.seed := 1
fr1_cpl_backpressure.args := +test=cpl_backpressure
fr1_cpl_backpressure.random := lup_top

# interference vectors

TESTS += model_cross_irc model_cross_l16_irc
model_cross_irc.f := dv/model/tests/test.f
model_cross_irc.top := lup_model_cross_tb
model_cross_irc.seed := 1
model_cross_irc.args := +irc +cases=dv/tests/cases/irc
model_cross_irc.random :=
model_cross_l16_irc.f := dv/model/tests/test_l16.f
model_cross_l16_irc.top := lup_model_cross_tb
model_cross_l16_irc.seed := 1
model_cross_l16_irc.args := +irc +cases=dv/tests/cases/l16_irc
model_cross_l16_irc.random :=

# interference-rejection combining in every build, and the register test of the FR1
# build; the random seeds draw interference vectors with +irc

TESTS += top_irc_carrier
top_irc_carrier.f := dv/tb/tb_fr2.f
top_irc_carrier.top := tb
top_irc_carrier.seed := 1
top_irc_carrier.args := +test=irc_carrier
top_irc_carrier.random :=

TESTS += top_irc_carrier_beamspace
top_irc_carrier_beamspace.f := dv/tb/tb_fr2.f
top_irc_carrier_beamspace.top := tb
top_irc_carrier_beamspace.seed := 1
top_irc_carrier_beamspace.args := +test=irc_carrier +mode=1
top_irc_carrier_beamspace.random :=

TESTS += top_irc_limits
top_irc_limits.f := dv/tb/tb_fr2.f
top_irc_limits.top := tb
top_irc_limits.seed := 1
top_irc_limits.args := +test=irc_limits
top_irc_limits.random :=

TESTS += top_irc_rank_deficient
top_irc_rank_deficient.f := dv/tb/tb_fr2.f
top_irc_rank_deficient.top := tb
top_irc_rank_deficient.seed := 1
top_irc_rank_deficient.args := +test=irc_rank_deficient
top_irc_rank_deficient.random :=

# known issue: bit error check, 2 of 576 bits of a 256-QAM user beside 5 vectors on a held lane
KNOWN_ISSUES += top_irc_stride_backpressure
top_irc_stride_backpressure.f := dv/tb/tb_fr2.f
top_irc_stride_backpressure.top := tb
top_irc_stride_backpressure.seed := 1
top_irc_stride_backpressure.args := +test=irc_stride_backpressure
top_irc_stride_backpressure.random := lup_top

TESTS += top_irc_read_error
top_irc_read_error.f := dv/tb/tb_fr2.f
top_irc_read_error.top := tb
top_irc_read_error.seed := 1
top_irc_read_error.args := +test=irc_read_error
top_irc_read_error.random := lup_top

TESTS += fr1_irc_carrier
fr1_irc_carrier.f := dv/tb/tb_fr1.f
fr1_irc_carrier.top := tb
fr1_irc_carrier.seed := 1
fr1_irc_carrier.args := +test=irc_carrier
fr1_irc_carrier.random :=

TESTS += fr1_irc_limits
fr1_irc_limits.f := dv/tb/tb_fr1.f
fr1_irc_limits.top := tb
fr1_irc_limits.seed := 1
fr1_irc_limits.args := +test=irc_limits
fr1_irc_limits.random :=

TESTS += fr1_irc_rank_deficient
fr1_irc_rank_deficient.f := dv/tb/tb_fr1.f
fr1_irc_rank_deficient.top := tb
fr1_irc_rank_deficient.seed := 1
fr1_irc_rank_deficient.args := +test=irc_rank_deficient
fr1_irc_rank_deficient.random :=

TESTS += fr1_irc_stride_backpressure
fr1_irc_stride_backpressure.f := dv/tb/tb_fr1.f
fr1_irc_stride_backpressure.top := tb
fr1_irc_stride_backpressure.seed := 1
fr1_irc_stride_backpressure.args := +test=irc_stride_backpressure
fr1_irc_stride_backpressure.random := lup_top

TESTS += fr1_irc_read_error
fr1_irc_read_error.f := dv/tb/tb_fr1.f
fr1_irc_read_error.top := tb
fr1_irc_read_error.seed := 1
fr1_irc_read_error.args := +test=irc_read_error
fr1_irc_read_error.random := lup_top

TESTS += l16_irc_carrier
l16_irc_carrier.f := dv/tb/tb_l16.f
l16_irc_carrier.top := tb
l16_irc_carrier.seed := 1
l16_irc_carrier.args := +test=irc_carrier
l16_irc_carrier.random :=

TESTS += l16_irc_limits
l16_irc_limits.f := dv/tb/tb_l16.f
l16_irc_limits.top := tb
l16_irc_limits.seed := 1
l16_irc_limits.args := +test=irc_limits
l16_irc_limits.random :=

TESTS += l16_irc_rank_deficient
l16_irc_rank_deficient.f := dv/tb/tb_l16.f
l16_irc_rank_deficient.top := tb
l16_irc_rank_deficient.seed := 1
l16_irc_rank_deficient.args := +test=irc_rank_deficient
l16_irc_rank_deficient.random :=

TESTS += l16_irc_stride_backpressure
l16_irc_stride_backpressure.f := dv/tb/tb_l16.f
l16_irc_stride_backpressure.top := tb
l16_irc_stride_backpressure.seed := 1
l16_irc_stride_backpressure.args := +test=irc_stride_backpressure
l16_irc_stride_backpressure.random := lup_top

TESTS += l16_irc_read_error
l16_irc_read_error.f := dv/tb/tb_l16.f
l16_irc_read_error.top := tb
l16_irc_read_error.seed := 1
l16_irc_read_error.args := +test=irc_read_error
l16_irc_read_error.random := lup_top

TESTS += top_irc_desc_checks
top_irc_desc_checks.f := dv/tb/tb_fr2.f
top_irc_desc_checks.top := tb
top_irc_desc_checks.seed := 1
top_irc_desc_checks.args := +test=irc_desc_checks
top_irc_desc_checks.random :=

TESTS += fr1_irc_desc_checks
fr1_irc_desc_checks.f := dv/tb/tb_fr1.f
fr1_irc_desc_checks.top := tb
fr1_irc_desc_checks.seed := 1
fr1_irc_desc_checks.args := +test=irc_desc_checks
fr1_irc_desc_checks.random :=

TESTS += l16_irc_desc_checks
l16_irc_desc_checks.f := dv/tb/tb_l16.f
l16_irc_desc_checks.top := tb
l16_irc_desc_checks.seed := 1
l16_irc_desc_checks.args := +test=irc_desc_checks
l16_irc_desc_checks.random :=

TESTS += top_irc_statistics
top_irc_statistics.f := dv/tb/tb_fr2.f
top_irc_statistics.top := tb
top_irc_statistics.seed := 1
top_irc_statistics.args := +test=irc_statistics
top_irc_statistics.random :=

TESTS += fr1_irc_statistics
fr1_irc_statistics.f := dv/tb/tb_fr1.f
fr1_irc_statistics.top := tb
fr1_irc_statistics.seed := 1
fr1_irc_statistics.args := +test=irc_statistics
fr1_irc_statistics.random :=

TESTS += l16_irc_statistics
l16_irc_statistics.f := dv/tb/tb_l16.f
l16_irc_statistics.top := tb
l16_irc_statistics.seed := 1
l16_irc_statistics.args := +test=irc_statistics
l16_irc_statistics.random :=

TESTS += top_irc_llr_saturations
top_irc_llr_saturations.f := dv/tb/tb_fr2.f
top_irc_llr_saturations.top := tb
top_irc_llr_saturations.seed := 1
top_irc_llr_saturations.args := +test=irc_llr_saturations
top_irc_llr_saturations.random :=

TESTS += l16_irc_llr_saturations
l16_irc_llr_saturations.f := dv/tb/tb_l16.f
l16_irc_llr_saturations.top := tb
l16_irc_llr_saturations.seed := 1
l16_irc_llr_saturations.args := +test=irc_llr_saturations
l16_irc_llr_saturations.random :=

TESTS += l16_k0_budget
l16_k0_budget.f := dv/tb/tb_l16.f
l16_k0_budget.top := tb
l16_k0_budget.seed := 1
l16_k0_budget.args := +test=l16_k0_budget
l16_k0_budget.random :=

TESTS += fr1_regs
fr1_regs.f := dv/tb/tb_fr1.f
fr1_regs.top := tb
fr1_regs.seed := 1
fr1_regs.args := +test=regs
fr1_regs.random :=

TESTS += top_fr2_random_11
top_fr2_random_11.f := dv/tb/tb_fr2.f
top_fr2_random_11.top := tb
top_fr2_random_11.seed := 11
top_fr2_random_11.args := +test=random +irc
top_fr2_random_11.random :=

TESTS += top_fr2_random_12
top_fr2_random_12.f := dv/tb/tb_fr2.f
top_fr2_random_12.top := tb
top_fr2_random_12.seed := 12
top_fr2_random_12.args := +test=random +irc
top_fr2_random_12.random :=

TESTS += fr1_random_11
fr1_random_11.f := dv/tb/tb_fr1.f
fr1_random_11.top := tb
fr1_random_11.seed := 11
fr1_random_11.args := +test=random +irc
fr1_random_11.random :=

TESTS += fr1_random_12
fr1_random_12.f := dv/tb/tb_fr1.f
fr1_random_12.top := tb
fr1_random_12.seed := 12
fr1_random_12.args := +test=random +irc
fr1_random_12.random :=

TESTS += l16_random_9
l16_random_9.f := dv/tb/tb_l16.f
l16_random_9.top := tb
l16_random_9.seed := 9
l16_random_9.args := +test=random +irc
l16_random_9.random :=

TESTS += l16_random_10
l16_random_10.f := dv/tb/tb_l16.f
l16_random_10.top := tb
l16_random_10.seed := 10
l16_random_10.args := +test=random +irc
l16_random_10.random :=

# Channel sets in every build. The random seeds draw the field with +cs.

TESTS += top_cs_carrier
top_cs_carrier.f := dv/tb/tb_fr2.f
top_cs_carrier.top := tb
top_cs_carrier.seed := 1
top_cs_carrier.args := +test=cs_carrier
top_cs_carrier.random :=

TESTS += top_cs_carrier_beamspace
top_cs_carrier_beamspace.f := dv/tb/tb_fr2.f
top_cs_carrier_beamspace.top := tb
top_cs_carrier_beamspace.seed := 1
top_cs_carrier_beamspace.args := +test=cs_carrier +mode=1
top_cs_carrier_beamspace.random :=

TESTS += top_cs_carrier_stride5
top_cs_carrier_stride5.f := dv/tb/tb_fr2.f
top_cs_carrier_stride5.top := tb
top_cs_carrier_stride5.seed := 1
top_cs_carrier_stride5.args := +test=cs_carrier +stride=5
top_cs_carrier_stride5.random :=

TESTS += top_cs_segment_budget
top_cs_segment_budget.f := dv/tb/tb_fr2.f
top_cs_segment_budget.top := tb
top_cs_segment_budget.seed := 1
top_cs_segment_budget.args := +test=cs_segment_budget
top_cs_segment_budget.random :=

TESTS += top_cs_desc_checks
top_cs_desc_checks.f := dv/tb/tb_fr2.f
top_cs_desc_checks.top := tb
top_cs_desc_checks.seed := 1
top_cs_desc_checks.args := +test=cs_desc_checks
top_cs_desc_checks.random :=

TESTS += top_cs_short_sets
top_cs_short_sets.f := dv/tb/tb_fr2.f
top_cs_short_sets.top := tb
top_cs_short_sets.seed := 1
top_cs_short_sets.args := +test=cs_short_sets
top_cs_short_sets.random :=

TESTS += top_cs_partial_pair
top_cs_partial_pair.f := dv/tb/tb_fr2.f
top_cs_partial_pair.top := tb
top_cs_partial_pair.seed := 1
top_cs_partial_pair.args := +test=cs_partial_pair
top_cs_partial_pair.random :=

TESTS += top_cs_stride_backpressure
top_cs_stride_backpressure.f := dv/tb/tb_fr2.f
top_cs_stride_backpressure.top := tb
top_cs_stride_backpressure.seed := 1
top_cs_stride_backpressure.args := +test=cs_stride_backpressure
top_cs_stride_backpressure.random :=

TESTS += top_cs_read_error
top_cs_read_error.f := dv/tb/tb_fr2.f
top_cs_read_error.top := tb
top_cs_read_error.seed := 1
top_cs_read_error.args := +test=cs_read_error
top_cs_read_error.random :=

TESTS += top_cs_abort
top_cs_abort.f := dv/tb/tb_fr2.f
top_cs_abort.top := tb
top_cs_abort.seed := 1
top_cs_abort.args := +test=cs_abort
top_cs_abort.random :=

TESTS += top_cs_irc
top_cs_irc.f := dv/tb/tb_fr2.f
top_cs_irc.top := tb
top_cs_irc.seed := 1
top_cs_irc.args := +test=cs_irc
top_cs_irc.random :=

TESTS += top_cs_rank_deficient
top_cs_rank_deficient.f := dv/tb/tb_fr2.f
top_cs_rank_deficient.top := tb
top_cs_rank_deficient.seed := 1
top_cs_rank_deficient.args := +test=cs_rank_deficient
top_cs_rank_deficient.random :=

TESTS += top_cs_random
top_cs_random.f := dv/tb/tb_fr2.f
top_cs_random.top := tb
top_cs_random.seed := 13
top_cs_random.args := +test=random +cs
top_cs_random.random :=

TESTS += fr1_cs_carrier
fr1_cs_carrier.f := dv/tb/tb_fr1.f
fr1_cs_carrier.top := tb
fr1_cs_carrier.seed := 1
fr1_cs_carrier.args := +test=cs_carrier
fr1_cs_carrier.random :=

TESTS += fr1_cs_segment_budget
fr1_cs_segment_budget.f := dv/tb/tb_fr1.f
fr1_cs_segment_budget.top := tb
fr1_cs_segment_budget.seed := 1
fr1_cs_segment_budget.args := +test=cs_segment_budget
fr1_cs_segment_budget.random :=

TESTS += fr1_cs_desc_checks
fr1_cs_desc_checks.f := dv/tb/tb_fr1.f
fr1_cs_desc_checks.top := tb
fr1_cs_desc_checks.seed := 1
fr1_cs_desc_checks.args := +test=cs_desc_checks
fr1_cs_desc_checks.random :=

TESTS += fr1_cs_short_sets
fr1_cs_short_sets.f := dv/tb/tb_fr1.f
fr1_cs_short_sets.top := tb
fr1_cs_short_sets.seed := 1
fr1_cs_short_sets.args := +test=cs_short_sets
fr1_cs_short_sets.random :=

TESTS += fr1_cs_partial_pair
fr1_cs_partial_pair.f := dv/tb/tb_fr1.f
fr1_cs_partial_pair.top := tb
fr1_cs_partial_pair.seed := 1
fr1_cs_partial_pair.args := +test=cs_partial_pair
fr1_cs_partial_pair.random :=

TESTS += fr1_cs_stride_backpressure
fr1_cs_stride_backpressure.f := dv/tb/tb_fr1.f
fr1_cs_stride_backpressure.top := tb
fr1_cs_stride_backpressure.seed := 1
fr1_cs_stride_backpressure.args := +test=cs_stride_backpressure
fr1_cs_stride_backpressure.random :=

TESTS += fr1_cs_read_error
fr1_cs_read_error.f := dv/tb/tb_fr1.f
fr1_cs_read_error.top := tb
fr1_cs_read_error.seed := 1
fr1_cs_read_error.args := +test=cs_read_error
fr1_cs_read_error.random :=

TESTS += fr1_cs_abort
fr1_cs_abort.f := dv/tb/tb_fr1.f
fr1_cs_abort.top := tb
fr1_cs_abort.seed := 1
fr1_cs_abort.args := +test=cs_abort
fr1_cs_abort.random :=

TESTS += fr1_cs_irc
fr1_cs_irc.f := dv/tb/tb_fr1.f
fr1_cs_irc.top := tb
fr1_cs_irc.seed := 1
fr1_cs_irc.args := +test=cs_irc
fr1_cs_irc.random :=

TESTS += fr1_cs_rank_deficient
fr1_cs_rank_deficient.f := dv/tb/tb_fr1.f
fr1_cs_rank_deficient.top := tb
fr1_cs_rank_deficient.seed := 1
fr1_cs_rank_deficient.args := +test=cs_rank_deficient
fr1_cs_rank_deficient.random :=

TESTS += fr1_cs_random
fr1_cs_random.f := dv/tb/tb_fr1.f
fr1_cs_random.top := tb
fr1_cs_random.seed := 13
fr1_cs_random.args := +test=random +cs
fr1_cs_random.random :=

TESTS += l16_cs_carrier
l16_cs_carrier.f := dv/tb/tb_l16.f
l16_cs_carrier.top := tb
l16_cs_carrier.seed := 1
l16_cs_carrier.args := +test=cs_carrier
l16_cs_carrier.random :=

TESTS += l16_cs_segment_budget
l16_cs_segment_budget.f := dv/tb/tb_l16.f
l16_cs_segment_budget.top := tb
l16_cs_segment_budget.seed := 1
l16_cs_segment_budget.args := +test=cs_segment_budget
l16_cs_segment_budget.random :=

TESTS += l16_cs_desc_checks
l16_cs_desc_checks.f := dv/tb/tb_l16.f
l16_cs_desc_checks.top := tb
l16_cs_desc_checks.seed := 1
l16_cs_desc_checks.args := +test=cs_desc_checks
l16_cs_desc_checks.random :=

TESTS += l16_cs_short_sets
l16_cs_short_sets.f := dv/tb/tb_l16.f
l16_cs_short_sets.top := tb
l16_cs_short_sets.seed := 1
l16_cs_short_sets.args := +test=cs_short_sets
l16_cs_short_sets.random :=

TESTS += l16_cs_partial_pair
l16_cs_partial_pair.f := dv/tb/tb_l16.f
l16_cs_partial_pair.top := tb
l16_cs_partial_pair.seed := 1
l16_cs_partial_pair.args := +test=cs_partial_pair
l16_cs_partial_pair.random :=

TESTS += l16_cs_stride_backpressure
l16_cs_stride_backpressure.f := dv/tb/tb_l16.f
l16_cs_stride_backpressure.top := tb
l16_cs_stride_backpressure.seed := 1
l16_cs_stride_backpressure.args := +test=cs_stride_backpressure
l16_cs_stride_backpressure.random :=

TESTS += l16_cs_read_error
l16_cs_read_error.f := dv/tb/tb_l16.f
l16_cs_read_error.top := tb
l16_cs_read_error.seed := 1
l16_cs_read_error.args := +test=cs_read_error
l16_cs_read_error.random :=

TESTS += l16_cs_abort
l16_cs_abort.f := dv/tb/tb_l16.f
l16_cs_abort.top := tb
l16_cs_abort.seed := 1
l16_cs_abort.args := +test=cs_abort
l16_cs_abort.random :=

TESTS += l16_cs_irc
l16_cs_irc.f := dv/tb/tb_l16.f
l16_cs_irc.top := tb
l16_cs_irc.seed := 1
l16_cs_irc.args := +test=cs_irc
l16_cs_irc.random :=

TESTS += l16_cs_rank_deficient
l16_cs_rank_deficient.f := dv/tb/tb_l16.f
l16_cs_rank_deficient.top := tb
l16_cs_rank_deficient.seed := 1
l16_cs_rank_deficient.args := +test=cs_rank_deficient
l16_cs_rank_deficient.random :=

TESTS += l16_cs_random
l16_cs_random.f := dv/tb/tb_l16.f
l16_cs_random.top := tb
l16_cs_random.seed := 13
l16_cs_random.args := +test=random +cs
l16_cs_random.random :=

# SQ_BASE and CQ_BASE, then CTRL.ENABLE, in back-to-back APB writes

TESTS += top_ring_base_enable
top_ring_base_enable.f := dv/tb/tb_fr2.f
top_ring_base_enable.top := tb
top_ring_base_enable.seed := 1
top_ring_base_enable.args := +test=ring_base_enable
top_ring_base_enable.random :=

TESTS += fr1_ring_base_enable
fr1_ring_base_enable.f := dv/tb/tb_fr1.f
fr1_ring_base_enable.top := tb
fr1_ring_base_enable.seed := 1
fr1_ring_base_enable.args := +test=ring_base_enable
fr1_ring_base_enable.random :=

TESTS += l16_ring_base_enable
l16_ring_base_enable.f := dv/tb/tb_l16.f
l16_ring_base_enable.top := tb
l16_ring_base_enable.seed := 1
l16_ring_base_enable.args := +test=ring_base_enable
l16_ring_base_enable.random :=

# descriptors dropped at a watchdog expiry, the 16-layer watchdog on matrix-port frames and a
# completion entry error at an odd ring entry
TESTS += top_wdog_drop
top_wdog_drop.f := dv/tb/tb_fr2.f
top_wdog_drop.top := tb
top_wdog_drop.seed := 1
top_wdog_drop.args := +test=wdog_drop
top_wdog_drop.random := lup_top

TESTS += fr1_wdog_drop
fr1_wdog_drop.f := dv/tb/tb_fr1.f
fr1_wdog_drop.top := tb
fr1_wdog_drop.seed := 1
fr1_wdog_drop.args := +test=wdog_drop
fr1_wdog_drop.random := lup_top

TESTS += l16_wdog_drop
l16_wdog_drop.f := dv/tb/tb_l16.f
l16_wdog_drop.top := tb
l16_wdog_drop.seed := 1
l16_wdog_drop.args := +test=wdog_drop
l16_wdog_drop.random := lup_top

TESTS += l16_cpl_error_odd
l16_cpl_error_odd.f := dv/tb/tb_l16.f
l16_cpl_error_odd.top := tb
l16_cpl_error_odd.seed := 1
l16_cpl_error_odd.args := +test=l16_cpl_error_odd
l16_cpl_error_odd.random := lup_top

TESTS += l16_wdog_matrix
l16_wdog_matrix.f := dv/tb/tb_l16.f
l16_wdog_matrix.top := tb
l16_wdog_matrix.seed := 1
l16_wdog_matrix.args := +test=l16_wdog_matrix
l16_wdog_matrix.random := lup_top

# channel sets: whole jobs of the reference model against the NumPy model

TESTS += model_cross_cs model_cross_l16_cs
model_cross_cs.f := dv/model/tests/test.f
model_cross_cs.top := lup_model_cross_tb
model_cross_cs.seed := 1
model_cross_cs.args := +cs +cases=dv/tests/cases/cs
model_cross_cs.random :=
model_cross_l16_cs.f := dv/model/tests/test_l16.f
model_cross_l16_cs.top := lup_model_cross_tb
model_cross_l16_cs.seed := 1
model_cross_l16_cs.args := +cs +cases=dv/tests/cases/l16_cs
model_cross_l16_cs.random :=

# the set geometry, the descriptor checks of set starts, and jobs with channel sets against
# one-set jobs of the same estimates and symbols
TESTS += model_cs model_cs_l16
model_cs.f := dv/model/tests/test.f
model_cs.top := lup_model_sets_tb
model_cs.seed := 1
model_cs.args := +seed=1
model_cs.random :=
model_cs_l16.f := dv/model/tests/test_l16.f
model_cs_l16.top := lup_model_sets_tb
model_cs_l16.seed := 1
model_cs_l16.args := +seed=1
model_cs_l16.random :=

# soft input: the model's soft mapper, basepoint terms, cancellation, per-element SINR, LLR
# lines and descriptor checks against properties of the number format and interface
# specifications
TESTS += model_soft model_soft_l16
model_soft.f := dv/model/tests/test.f
model_soft.top := lup_model_soft_tb
model_soft.seed := 1
model_soft.args := +seed=1
model_soft.random :=
model_soft_l16.f := dv/model/tests/test_l16.f
model_soft_l16.top := lup_model_soft_tb
model_soft_l16.seed := 1
model_soft_l16.args := +seed=1
model_soft_l16.random :=

# channel sets at the ends of the matrix region, with a partial last group, and after a
# watchdog kill

TESTS += top_cs_region_bound
top_cs_region_bound.f := dv/tb/tb_fr2.f
top_cs_region_bound.top := tb
top_cs_region_bound.seed := 1
top_cs_region_bound.args := +test=cs_region_bound
top_cs_region_bound.random :=

TESTS += fr1_cs_region_bound
fr1_cs_region_bound.f := dv/tb/tb_fr1.f
fr1_cs_region_bound.top := tb
fr1_cs_region_bound.seed := 1
fr1_cs_region_bound.args := +test=cs_region_bound
fr1_cs_region_bound.random :=

TESTS += l16_cs_region_bound
l16_cs_region_bound.f := dv/tb/tb_l16.f
l16_cs_region_bound.top := tb
l16_cs_region_bound.seed := 1
l16_cs_region_bound.args := +test=cs_region_bound
l16_cs_region_bound.random :=

TESTS += fr1_cs_partial_sets
fr1_cs_partial_sets.f := dv/tb/tb_fr1.f
fr1_cs_partial_sets.top := tb
fr1_cs_partial_sets.seed := 1
fr1_cs_partial_sets.args := +test=cs_partial_sets
fr1_cs_partial_sets.random :=

TESTS += top_cs_wdog_restart
top_cs_wdog_restart.f := dv/tb/tb_fr2.f
top_cs_wdog_restart.top := tb
top_cs_wdog_restart.seed := 1
top_cs_wdog_restart.args := +test=cs_wdog_restart
top_cs_wdog_restart.random :=

TESTS += l16_cs_wdog_restart
l16_cs_wdog_restart.f := dv/tb/tb_l16.f
l16_cs_wdog_restart.top := tb
l16_cs_wdog_restart.seed := 1
l16_cs_wdog_restart.args := +test=cs_wdog_restart
l16_cs_wdog_restart.random :=

# make test in CI

# make test, which CI runs, leaves out the tests named below, and make
# test-full runs every test of the list. They are the random seeds beyond the
# first of each build with and without interference vectors, and the carriers
# that repeat a build and mode that another carrier of the same target
# measures. Every unit bench, every directed top-level test and one carrier
# for each throughput target stay in make test.
TEST_FULL_ONLY :=
TEST_FULL_ONLY += top_fr2_random_2 top_fr2_random_3 top_fr2_random_4 top_fr2_random_5
TEST_FULL_ONLY += top_fr2_random_6 top_fr2_random_7 top_fr2_random_8 top_fr2_random_9
TEST_FULL_ONLY += top_fr2_random_10 top_fr2_random_12
TEST_FULL_ONLY += fr1_random_2 fr1_random_3 fr1_random_4 fr1_random_5 fr1_random_6
TEST_FULL_ONLY += fr1_random_7 fr1_random_8 fr1_random_9 fr1_random_10 fr1_random_12
TEST_FULL_ONLY += l16_random_2 l16_random_3 l16_random_4 l16_random_5 l16_random_6
TEST_FULL_ONLY += l16_random_7 l16_random_8 l16_random_10
TEST_FULL_ONLY += l16_carrier_stride15 top_irc_carrier_beamspace
TEST_FULL_ONLY += top_cs_carrier_beamspace top_cs_carrier_stride5
TEST_FULL_ONLY += top_soft_carrier_beamspace

# coverage in CI

# make coverage, which CI runs, leaves out the tests named below, and make
# coverage-full runs them too. A test that no group names joins both. The
# tests left out add CPU time but few lines and branches and no cover point
# (test plan, Coverage), and each still runs in make test and make
# test-verilator.
COVERAGE_FULL_ONLY :=

# full-carrier runs, the longest runs of each build
COVERAGE_FULL_ONLY += top_fr2_carrier top_fr2_carrier_beamspace fr1_carrier
COVERAGE_FULL_ONLY += l16_carrier l16_carrier_stride15

# random seeds, except the first of the FR1 build. The 16-layer seeds are the
# longest runs, and two branches of the 16-layer build are reached by no other
# test. The cover point of gating thresholds in the 16-layer build is hit by
# l16_gating.
COVERAGE_FULL_ONLY += top_fr2_random_1 top_fr2_random_11 fr1_random_11 l16_random_1 l16_random_9
COVERAGE_FULL_ONLY += top_fr2_random_2 top_fr2_random_3 top_fr2_random_4 top_fr2_random_5
COVERAGE_FULL_ONLY += top_fr2_random_6 top_fr2_random_7 top_fr2_random_8 top_fr2_random_9
COVERAGE_FULL_ONLY += top_fr2_random_10
COVERAGE_FULL_ONLY += fr1_random_2 fr1_random_3 fr1_random_4 fr1_random_5 fr1_random_6
COVERAGE_FULL_ONLY += fr1_random_7 fr1_random_8 fr1_random_9 fr1_random_10
COVERAGE_FULL_ONLY += l16_random_2 l16_random_3 l16_random_4 l16_random_5 l16_random_6
COVERAGE_FULL_ONLY += l16_random_7 l16_random_8

# directed tests of the top-level bench whose points the tests kept reach too
COVERAGE_FULL_ONLY += top_irc_carrier l16_users l16_ring_4k l16_read_error l16_abort
COVERAGE_FULL_ONLY += l16_wr_backpressure_stride l16_reset_traffic l16_irc_limits
COVERAGE_FULL_ONLY += l16_irc_read_error

# unit benches whose lines the top-level tests reach, each a Verilator build of its own
COVERAGE_FULL_ONLY += common_skid_1 common_skid_2 common_ram_sp common_rst_sync
COVERAGE_FULL_ONLY += lane_feeder_1 lane_feeder_2 lane_feeder_l16_1 lane_feeder_l16_2
COVERAGE_FULL_ONLY += wr_dma_1 wr_dma_2 wr_dma_l16 wr_dma_l16_2 job_engine_fr1
COVERAGE_FULL_ONLY += fft_1 llr_1 llr_l16 llr_l16_2 ipu_1 ipu_2 ipu_l16 bpu_1 bpu_l16
COVERAGE_FULL_ONLY += eq_1 eq_2 eq_l16

# formal property wrappers run in the simulator, whose lines the top-level tests and the
# unit benches above reach
COVERAGE_FULL_ONLY += formal_fifo_1 formal_fifo_2 formal_ipu_1 formal_ipu_2
COVERAGE_FULL_ONLY += formal_wr_dma_1 formal_wr_dma_2 formal_lane_feeder_1
COVERAGE_FULL_ONLY += formal_lane_feeder_2 formal_lane_feeder_hseq formal_job_engine_1
COVERAGE_FULL_ONLY += formal_job_engine_2 formal_rd_dma_1 formal_rd_dma_2
COVERAGE_FULL_ONLY += formal_rd_dma_l16_1 formal_rd_dma_l16_2 formal_llr_queue_1
COVERAGE_FULL_ONLY += formal_llr_queue_l16_1 formal_llr_queue_l16_2
COVERAGE_FULL_ONLY += formal_lane_feeder_hring_l16_1 formal_lane_feeder_hring_l16_2
COVERAGE_FULL_ONLY += formal_lane_feeder_hseq8 formal_lane_feeder_hring_1
COVERAGE_FULL_ONLY += formal_lane_feeder_hring_2

# the full carriers of interference-rejection combining in the FR1 and 16-layer builds,
# and the second random seed with interference vectors of each build
COVERAGE_FULL_ONLY += fr1_irc_carrier l16_irc_carrier
COVERAGE_FULL_ONLY += top_fr2_random_12 fr1_random_12 l16_random_10

# the carriers with channel sets, the stride-5 one reported without a target, and the
# random seeds with channel sets
COVERAGE_FULL_ONLY += top_cs_carrier top_cs_carrier_beamspace top_cs_carrier_stride5
COVERAGE_FULL_ONLY += fr1_cs_carrier l16_cs_carrier
COVERAGE_FULL_ONLY += top_cs_random fr1_cs_random l16_cs_random

# the carriers with priors
COVERAGE_FULL_ONLY += top_soft_carrier top_soft_carrier_beamspace fr1_soft_carrier
COVERAGE_FULL_ONLY += l16_soft_carrier

# resets with write bursts open at several points of a job, in every build. In the FR1
# build it is the only test of CI's coverage that hits reset_write_open_c, and in the FR2
# build the only one besides top_reset_traffic, whose single reset hits it in one cycle.
TESTS += l16_reset_write_bursts
l16_reset_write_bursts.f := dv/tb/tb_l16.f
l16_reset_write_bursts.top := tb
l16_reset_write_bursts.seed := 1
l16_reset_write_bursts.args := +test=reset_write_bursts
l16_reset_write_bursts.random :=

TESTS += fr1_reset_write_bursts
fr1_reset_write_bursts.f := dv/tb/tb_fr1.f
fr1_reset_write_bursts.top := tb
fr1_reset_write_bursts.seed := 1
fr1_reset_write_bursts.args := +test=reset_write_bursts
fr1_reset_write_bursts.random :=

TESTS += top_reset_write_bursts
top_reset_write_bursts.f := dv/tb/tb_fr2.f
top_reset_write_bursts.top := tb
top_reset_write_bursts.seed := 1
top_reset_write_bursts.args := +test=reset_write_bursts
top_reset_write_bursts.random :=

# soft input at the top level in every build: checks 0x0C, 0x0E and 0x0F, the header read and a
# header read error, and one small job, each as BUILD.SOFT gives
TESTS += top_soft_desc_checks fr1_soft_desc_checks l16_soft_desc_checks
TESTS += top_soft_small fr1_soft_small l16_soft_small
top_soft_desc_checks.f := dv/tb/tb_fr2.f
top_soft_desc_checks.top := tb
top_soft_desc_checks.seed := 1
top_soft_desc_checks.args := +test=soft_desc_checks
top_soft_desc_checks.random :=
top_soft_small.f := dv/tb/tb_fr2.f
top_soft_small.top := tb
top_soft_small.seed := 1
top_soft_small.args := +test=soft_small
top_soft_small.random :=
fr1_soft_desc_checks.f := dv/tb/tb_fr1.f
fr1_soft_desc_checks.top := tb
fr1_soft_desc_checks.seed := 1
fr1_soft_desc_checks.args := +test=soft_desc_checks
fr1_soft_desc_checks.random :=
fr1_soft_small.f := dv/tb/tb_fr1.f
fr1_soft_small.top := tb
fr1_soft_small.seed := 1
fr1_soft_small.args := +test=soft_small
fr1_soft_small.random :=
l16_soft_desc_checks.f := dv/tb/tb_l16.f
l16_soft_desc_checks.top := tb
l16_soft_desc_checks.seed := 1
l16_soft_desc_checks.args := +test=soft_desc_checks
l16_soft_desc_checks.random :=
l16_soft_small.f := dv/tb/tb_l16.f
l16_soft_small.top := tb
l16_soft_small.seed := 1
l16_soft_small.args := +test=soft_small
l16_soft_small.random :=

# soft input at the top level: the carriers with priors, job shapes, the other features
# beside priors, read errors, abort and watchdog, and traffic and reset
TESTS += top_soft_carrier top_soft_carrier_beamspace fr1_soft_carrier l16_soft_carrier
top_soft_carrier.f := dv/tb/tb_fr2.f
top_soft_carrier.top := tb
top_soft_carrier.seed := 1
top_soft_carrier.args := +test=soft_carrier
top_soft_carrier.random :=
top_soft_carrier_beamspace.f := dv/tb/tb_fr2.f
top_soft_carrier_beamspace.top := tb
top_soft_carrier_beamspace.seed := 1
top_soft_carrier_beamspace.args := +test=soft_carrier +mode=1
top_soft_carrier_beamspace.random :=
fr1_soft_carrier.f := dv/tb/tb_fr1.f
fr1_soft_carrier.top := tb
fr1_soft_carrier.seed := 1
fr1_soft_carrier.args := +test=soft_carrier
fr1_soft_carrier.random :=
l16_soft_carrier.f := dv/tb/tb_l16.f
l16_soft_carrier.top := tb
l16_soft_carrier.seed := 1
l16_soft_carrier.args := +test=soft_carrier
l16_soft_carrier.random :=
TESTS += top_soft_shapes fr1_soft_shapes l16_soft_shapes
top_soft_shapes.f := dv/tb/tb_fr2.f
top_soft_shapes.top := tb
top_soft_shapes.seed := 1
top_soft_shapes.args := +test=soft_shapes
top_soft_shapes.random :=
fr1_soft_shapes.f := dv/tb/tb_fr1.f
fr1_soft_shapes.top := tb
fr1_soft_shapes.seed := 1
fr1_soft_shapes.args := +test=soft_shapes
fr1_soft_shapes.random :=
l16_soft_shapes.f := dv/tb/tb_l16.f
l16_soft_shapes.top := tb
l16_soft_shapes.seed := 1
l16_soft_shapes.args := +test=soft_shapes
l16_soft_shapes.random :=
TESTS += top_soft_limits fr1_soft_limits l16_soft_limits
top_soft_limits.f := dv/tb/tb_fr2.f
top_soft_limits.top := tb
top_soft_limits.seed := 1
top_soft_limits.args := +test=soft_limits
top_soft_limits.random :=
fr1_soft_limits.f := dv/tb/tb_fr1.f
fr1_soft_limits.top := tb
fr1_soft_limits.seed := 1
fr1_soft_limits.args := +test=soft_limits
fr1_soft_limits.random :=
l16_soft_limits.f := dv/tb/tb_l16.f
l16_soft_limits.top := tb
l16_soft_limits.seed := 1
l16_soft_limits.args := +test=soft_limits
l16_soft_limits.random :=
TESTS += top_soft_floored fr1_soft_floored l16_soft_floored
top_soft_floored.f := dv/tb/tb_fr2.f
top_soft_floored.top := tb
top_soft_floored.seed := 1
top_soft_floored.args := +test=soft_floored
top_soft_floored.random :=
fr1_soft_floored.f := dv/tb/tb_fr1.f
fr1_soft_floored.top := tb
fr1_soft_floored.seed := 1
fr1_soft_floored.args := +test=soft_floored
fr1_soft_floored.random :=
l16_soft_floored.f := dv/tb/tb_l16.f
l16_soft_floored.top := tb
l16_soft_floored.seed := 1
l16_soft_floored.args := +test=soft_floored
l16_soft_floored.random :=
TESTS += top_soft_errors fr1_soft_errors l16_soft_errors
top_soft_errors.f := dv/tb/tb_fr2.f
top_soft_errors.top := tb
top_soft_errors.seed := 1
top_soft_errors.args := +test=soft_errors
top_soft_errors.random :=
fr1_soft_errors.f := dv/tb/tb_fr1.f
fr1_soft_errors.top := tb
fr1_soft_errors.seed := 1
fr1_soft_errors.args := +test=soft_errors
fr1_soft_errors.random :=
l16_soft_errors.f := dv/tb/tb_l16.f
l16_soft_errors.top := tb
l16_soft_errors.seed := 1
l16_soft_errors.args := +test=soft_errors
l16_soft_errors.random :=
TESTS += top_soft_abort_wdog fr1_soft_abort_wdog l16_soft_abort_wdog
top_soft_abort_wdog.f := dv/tb/tb_fr2.f
top_soft_abort_wdog.top := tb
top_soft_abort_wdog.seed := 1
top_soft_abort_wdog.args := +test=soft_abort_wdog
top_soft_abort_wdog.random :=
fr1_soft_abort_wdog.f := dv/tb/tb_fr1.f
fr1_soft_abort_wdog.top := tb
fr1_soft_abort_wdog.seed := 1
fr1_soft_abort_wdog.args := +test=soft_abort_wdog
fr1_soft_abort_wdog.random :=
l16_soft_abort_wdog.f := dv/tb/tb_l16.f
l16_soft_abort_wdog.top := tb
l16_soft_abort_wdog.seed := 1
l16_soft_abort_wdog.args := +test=soft_abort_wdog
l16_soft_abort_wdog.random :=
TESTS += top_soft_traffic fr1_soft_traffic l16_soft_traffic
top_soft_traffic.f := dv/tb/tb_fr2.f
top_soft_traffic.top := tb
top_soft_traffic.seed := 1
top_soft_traffic.args := +test=soft_traffic
top_soft_traffic.random :=
fr1_soft_traffic.f := dv/tb/tb_fr1.f
fr1_soft_traffic.top := tb
fr1_soft_traffic.seed := 1
fr1_soft_traffic.args := +test=soft_traffic
fr1_soft_traffic.random :=
l16_soft_traffic.f := dv/tb/tb_l16.f
l16_soft_traffic.top := tb
l16_soft_traffic.seed := 1
l16_soft_traffic.args := +test=soft_traffic
l16_soft_traffic.random :=

# soft input with a zero NPI in every build: no noise, exact estimates, one user alone and
# users whose priors leave no variance
TESTS += top_soft_zero_npi fr1_soft_zero_npi l16_soft_zero_npi
top_soft_zero_npi.f := dv/tb/tb_fr2.f
top_soft_zero_npi.top := tb
top_soft_zero_npi.seed := 1
top_soft_zero_npi.args := +test=soft_zero_npi
top_soft_zero_npi.random :=
fr1_soft_zero_npi.f := dv/tb/tb_fr1.f
fr1_soft_zero_npi.top := tb
fr1_soft_zero_npi.seed := 1
fr1_soft_zero_npi.args := +test=soft_zero_npi
fr1_soft_zero_npi.random :=
l16_soft_zero_npi.f := dv/tb/tb_l16.f
l16_soft_zero_npi.top := tb
l16_soft_zero_npi.seed := 1
l16_soft_zero_npi.args := +test=soft_zero_npi
l16_soft_zero_npi.random :=

# soft-input and plain jobs of Umax users back to back, each next job's first frame close
# behind the last frame of the job before, in every build
TESTS += top_soft_back_to_back fr1_soft_back_to_back l16_soft_back_to_back
top_soft_back_to_back.f := dv/tb/tb_fr2.f
top_soft_back_to_back.top := tb
top_soft_back_to_back.seed := 1
top_soft_back_to_back.args := +test=soft_back_to_back
top_soft_back_to_back.random :=
fr1_soft_back_to_back.f := dv/tb/tb_fr1.f
fr1_soft_back_to_back.top := tb
fr1_soft_back_to_back.seed := 1
fr1_soft_back_to_back.args := +test=soft_back_to_back
fr1_soft_back_to_back.random :=
l16_soft_back_to_back.f := dv/tb/tb_l16.f
l16_soft_back_to_back.top := tb
l16_soft_back_to_back.seed := 1
l16_soft_back_to_back.args := +test=soft_back_to_back
l16_soft_back_to_back.random :=

# soft input at its edges in every build: decoded users beside users without priors and
# extrinsic LLRs, abort and watchdog at a held header, checks 0x0E and 0x0F at their limits,
# a channel set at every symbol, the check time of soft-input descriptors, a cancellation
# that saturates xs, and an abort around a read error on a header
TESTS += top_soft_decoded_users fr1_soft_decoded_users l16_soft_decoded_users
TESTS += top_soft_header_kill fr1_soft_header_kill l16_soft_header_kill
TESTS += top_soft_check_edges fr1_soft_check_edges l16_soft_check_edges
TESTS += top_soft_every_symbol fr1_soft_every_symbol l16_soft_every_symbol
TESTS += top_soft_check_timing fr1_soft_check_timing l16_soft_check_timing
TESTS += top_soft_cancel_saturation fr1_soft_cancel_saturation l16_soft_cancel_saturation
TESTS += top_soft_header_race fr1_soft_header_race l16_soft_header_race
top_soft_decoded_users.f := dv/tb/tb_fr2.f
top_soft_decoded_users.top := tb
top_soft_decoded_users.seed := 1
top_soft_decoded_users.args := +test=soft_decoded_users
top_soft_decoded_users.random :=
fr1_soft_decoded_users.f := dv/tb/tb_fr1.f
fr1_soft_decoded_users.top := tb
fr1_soft_decoded_users.seed := 1
fr1_soft_decoded_users.args := +test=soft_decoded_users
fr1_soft_decoded_users.random :=
l16_soft_decoded_users.f := dv/tb/tb_l16.f
l16_soft_decoded_users.top := tb
l16_soft_decoded_users.seed := 1
l16_soft_decoded_users.args := +test=soft_decoded_users
l16_soft_decoded_users.random :=
top_soft_header_kill.f := dv/tb/tb_fr2.f
top_soft_header_kill.top := tb
top_soft_header_kill.seed := 1
top_soft_header_kill.args := +test=soft_header_kill
top_soft_header_kill.random :=
fr1_soft_header_kill.f := dv/tb/tb_fr1.f
fr1_soft_header_kill.top := tb
fr1_soft_header_kill.seed := 1
fr1_soft_header_kill.args := +test=soft_header_kill
fr1_soft_header_kill.random :=
l16_soft_header_kill.f := dv/tb/tb_l16.f
l16_soft_header_kill.top := tb
l16_soft_header_kill.seed := 1
l16_soft_header_kill.args := +test=soft_header_kill
l16_soft_header_kill.random :=
top_soft_check_edges.f := dv/tb/tb_fr2.f
top_soft_check_edges.top := tb
top_soft_check_edges.seed := 1
top_soft_check_edges.args := +test=soft_check_edges
top_soft_check_edges.random :=
fr1_soft_check_edges.f := dv/tb/tb_fr1.f
fr1_soft_check_edges.top := tb
fr1_soft_check_edges.seed := 1
fr1_soft_check_edges.args := +test=soft_check_edges
fr1_soft_check_edges.random :=
l16_soft_check_edges.f := dv/tb/tb_l16.f
l16_soft_check_edges.top := tb
l16_soft_check_edges.seed := 1
l16_soft_check_edges.args := +test=soft_check_edges
l16_soft_check_edges.random :=
top_soft_every_symbol.f := dv/tb/tb_fr2.f
top_soft_every_symbol.top := tb
top_soft_every_symbol.seed := 1
top_soft_every_symbol.args := +test=soft_every_symbol
top_soft_every_symbol.random :=
fr1_soft_every_symbol.f := dv/tb/tb_fr1.f
fr1_soft_every_symbol.top := tb
fr1_soft_every_symbol.seed := 1
fr1_soft_every_symbol.args := +test=soft_every_symbol
fr1_soft_every_symbol.random :=
l16_soft_every_symbol.f := dv/tb/tb_l16.f
l16_soft_every_symbol.top := tb
l16_soft_every_symbol.seed := 1
l16_soft_every_symbol.args := +test=soft_every_symbol
l16_soft_every_symbol.random :=
top_soft_check_timing.f := dv/tb/tb_fr2.f
top_soft_check_timing.top := tb
top_soft_check_timing.seed := 1
top_soft_check_timing.args := +test=soft_check_timing
top_soft_check_timing.random :=
fr1_soft_check_timing.f := dv/tb/tb_fr1.f
fr1_soft_check_timing.top := tb
fr1_soft_check_timing.seed := 1
fr1_soft_check_timing.args := +test=soft_check_timing
fr1_soft_check_timing.random :=
l16_soft_check_timing.f := dv/tb/tb_l16.f
l16_soft_check_timing.top := tb
l16_soft_check_timing.seed := 1
l16_soft_check_timing.args := +test=soft_check_timing
l16_soft_check_timing.random :=
top_soft_cancel_saturation.f := dv/tb/tb_fr2.f
top_soft_cancel_saturation.top := tb
top_soft_cancel_saturation.seed := 1
top_soft_cancel_saturation.args := +test=soft_cancel_saturation
top_soft_cancel_saturation.random :=
fr1_soft_cancel_saturation.f := dv/tb/tb_fr1.f
fr1_soft_cancel_saturation.top := tb
fr1_soft_cancel_saturation.seed := 1
fr1_soft_cancel_saturation.args := +test=soft_cancel_saturation
fr1_soft_cancel_saturation.random :=
l16_soft_cancel_saturation.f := dv/tb/tb_l16.f
l16_soft_cancel_saturation.top := tb
l16_soft_cancel_saturation.seed := 1
l16_soft_cancel_saturation.args := +test=soft_cancel_saturation
l16_soft_cancel_saturation.random :=
top_soft_header_race.f := dv/tb/tb_fr2.f
top_soft_header_race.top := tb
top_soft_header_race.seed := 1
top_soft_header_race.args := +test=soft_header_race
top_soft_header_race.random :=
fr1_soft_header_race.f := dv/tb/tb_fr1.f
fr1_soft_header_race.top := tb
fr1_soft_header_race.seed := 1
fr1_soft_header_race.args := +test=soft_header_race
fr1_soft_header_race.random :=
l16_soft_header_race.f := dv/tb/tb_l16.f
l16_soft_header_race.top := tb
l16_soft_header_race.seed := 1
l16_soft_header_race.args := +test=soft_header_race
l16_soft_header_race.random :=

# soft input: whole jobs of the reference model against the NumPy model, with and without
# priors
TESTS += model_cross_soft model_cross_l16_soft
model_cross_soft.f := dv/model/tests/test.f
model_cross_soft.top := lup_model_cross_tb
model_cross_soft.seed := 1
model_cross_soft.args := +soft +cases=dv/tests/cases/soft
model_cross_soft.random :=
model_cross_l16_soft.f := dv/model/tests/test_l16.f
model_cross_l16_soft.top := lup_model_cross_tb
model_cross_l16_soft.seed := 1
model_cross_l16_soft.args := +soft +cases=dv/tests/cases/l16_soft
model_cross_l16_soft.random :=

# STATUS in every cycle after an abort of an idle engine, in every build
TESTS += top_abort_idle_status fr1_abort_idle_status l16_abort_idle_status
top_abort_idle_status.f := dv/tb/tb_fr2.f
top_abort_idle_status.top := tb
top_abort_idle_status.seed := 1
top_abort_idle_status.args := +test=abort_idle_status
top_abort_idle_status.random := lup_top
fr1_abort_idle_status.f := dv/tb/tb_fr1.f
fr1_abort_idle_status.top := tb
fr1_abort_idle_status.seed := 1
fr1_abort_idle_status.args := +test=abort_idle_status
fr1_abort_idle_status.random := lup_top
l16_abort_idle_status.f := dv/tb/tb_l16.f
l16_abort_idle_status.top := tb
l16_abort_idle_status.seed := 1
l16_abort_idle_status.args := +test=abort_idle_status
l16_abort_idle_status.random := lup_top

# the register hole, ID and BUILD accessed with the setup phase in reset, in every build
TESTS += top_reset_hole fr1_reset_hole l16_reset_hole
top_reset_hole.f := dv/tb/tb_fr2.f
top_reset_hole.top := tb
top_reset_hole.seed := 1
top_reset_hole.args := +test=reset_hole
top_reset_hole.random := lup_top
fr1_reset_hole.f := dv/tb/tb_fr1.f
fr1_reset_hole.top := tb
fr1_reset_hole.seed := 1
fr1_reset_hole.args := +test=reset_hole
fr1_reset_hole.random := lup_top
l16_reset_hole.f := dv/tb/tb_l16.f
l16_reset_hole.top := tb
l16_reset_hole.seed := 1
l16_reset_hole.args := +test=reset_hole
l16_reset_hole.random := lup_top

# register corners
TESTS += top_regs_fields fr1_regs_fields l16_regs_fields
top_regs_fields.f := dv/tb/tb_fr2.f
top_regs_fields.top := tb
top_regs_fields.seed := 1
top_regs_fields.args := +test=regs_fields
top_regs_fields.random := lup_top
fr1_regs_fields.f := dv/tb/tb_fr1.f
fr1_regs_fields.top := tb
fr1_regs_fields.seed := 1
fr1_regs_fields.args := +test=regs_fields
fr1_regs_fields.random := lup_top
l16_regs_fields.f := dv/tb/tb_l16.f
l16_regs_fields.top := tb
l16_regs_fields.seed := 1
l16_regs_fields.args := +test=regs_fields
l16_regs_fields.random := lup_top

TESTS += top_cpl_reg_timing fr1_cpl_reg_timing l16_cpl_reg_timing
top_cpl_reg_timing.f := dv/tb/tb_fr2.f
top_cpl_reg_timing.top := tb
top_cpl_reg_timing.seed := 1
top_cpl_reg_timing.args := +test=cpl_reg_timing
top_cpl_reg_timing.random := lup_top
fr1_cpl_reg_timing.f := dv/tb/tb_fr1.f
fr1_cpl_reg_timing.top := tb
fr1_cpl_reg_timing.seed := 1
fr1_cpl_reg_timing.args := +test=cpl_reg_timing
fr1_cpl_reg_timing.random := lup_top
l16_cpl_reg_timing.f := dv/tb/tb_l16.f
l16_cpl_reg_timing.top := tb
l16_cpl_reg_timing.seed := 1
l16_cpl_reg_timing.args := +test=cpl_reg_timing
l16_cpl_reg_timing.random := lup_top

TESTS += top_sq_head_timing fr1_sq_head_timing l16_sq_head_timing
top_sq_head_timing.f := dv/tb/tb_fr2.f
top_sq_head_timing.top := tb
top_sq_head_timing.seed := 1
top_sq_head_timing.args := +test=sq_head_timing
top_sq_head_timing.random := lup_top
fr1_sq_head_timing.f := dv/tb/tb_fr1.f
fr1_sq_head_timing.top := tb
fr1_sq_head_timing.seed := 1
fr1_sq_head_timing.args := +test=sq_head_timing
fr1_sq_head_timing.random := lup_top
l16_sq_head_timing.f := dv/tb/tb_l16.f
l16_sq_head_timing.top := tb
l16_sq_head_timing.seed := 1
l16_sq_head_timing.args := +test=sq_head_timing
l16_sq_head_timing.random := lup_top

TESTS += top_irq_bits fr1_irq_bits l16_irq_bits
top_irq_bits.f := dv/tb/tb_fr2.f
top_irq_bits.top := tb
top_irq_bits.seed := 1
top_irq_bits.args := +test=irq_bits
top_irq_bits.random := lup_top
fr1_irq_bits.f := dv/tb/tb_fr1.f
fr1_irq_bits.top := tb
fr1_irq_bits.seed := 1
fr1_irq_bits.args := +test=irq_bits
fr1_irq_bits.random := lup_top
l16_irq_bits.f := dv/tb/tb_l16.f
l16_irq_bits.top := tb
l16_irq_bits.seed := 1
l16_irq_bits.args := +test=irq_bits
l16_irq_bits.random := lup_top

TESTS += top_w1c_halt_race fr1_w1c_halt_race l16_w1c_halt_race
top_w1c_halt_race.f := dv/tb/tb_fr2.f
top_w1c_halt_race.top := tb
top_w1c_halt_race.seed := 1
top_w1c_halt_race.args := +test=w1c_halt_race
top_w1c_halt_race.random := lup_top
fr1_w1c_halt_race.f := dv/tb/tb_fr1.f
fr1_w1c_halt_race.top := tb
fr1_w1c_halt_race.seed := 1
fr1_w1c_halt_race.args := +test=w1c_halt_race
fr1_w1c_halt_race.random := lup_top
l16_w1c_halt_race.f := dv/tb/tb_l16.f
l16_w1c_halt_race.top := tb
l16_w1c_halt_race.seed := 1
l16_w1c_halt_race.args := +test=w1c_halt_race
l16_w1c_halt_race.random := lup_top

TESTS += top_halt_cause_order fr1_halt_cause_order l16_halt_cause_order
top_halt_cause_order.f := dv/tb/tb_fr2.f
top_halt_cause_order.top := tb
top_halt_cause_order.seed := 1
top_halt_cause_order.args := +test=halt_cause_order
top_halt_cause_order.random := lup_top
fr1_halt_cause_order.f := dv/tb/tb_fr1.f
fr1_halt_cause_order.top := tb
fr1_halt_cause_order.seed := 1
fr1_halt_cause_order.args := +test=halt_cause_order
fr1_halt_cause_order.random := lup_top
l16_halt_cause_order.f := dv/tb/tb_l16.f
l16_halt_cause_order.top := tb
l16_halt_cause_order.seed := 1
l16_halt_cause_order.args := +test=halt_cause_order
l16_halt_cause_order.random := lup_top

TESTS += top_ctrl_timing fr1_ctrl_timing l16_ctrl_timing
top_ctrl_timing.f := dv/tb/tb_fr2.f
top_ctrl_timing.top := tb
top_ctrl_timing.seed := 1
top_ctrl_timing.args := +test=ctrl_timing
top_ctrl_timing.random := lup_top
fr1_ctrl_timing.f := dv/tb/tb_fr1.f
fr1_ctrl_timing.top := tb
fr1_ctrl_timing.seed := 1
fr1_ctrl_timing.args := +test=ctrl_timing
fr1_ctrl_timing.random := lup_top
l16_ctrl_timing.f := dv/tb/tb_l16.f
l16_ctrl_timing.top := tb
l16_ctrl_timing.seed := 1
l16_ctrl_timing.args := +test=ctrl_timing
l16_ctrl_timing.random := lup_top

TESTS += top_doorbell_race fr1_doorbell_race l16_doorbell_race
top_doorbell_race.f := dv/tb/tb_fr2.f
top_doorbell_race.top := tb
top_doorbell_race.seed := 1
top_doorbell_race.args := +test=doorbell_race
top_doorbell_race.random := lup_top
fr1_doorbell_race.f := dv/tb/tb_fr1.f
fr1_doorbell_race.top := tb
fr1_doorbell_race.seed := 1
fr1_doorbell_race.args := +test=doorbell_race
fr1_doorbell_race.random := lup_top
l16_doorbell_race.f := dv/tb/tb_l16.f
l16_doorbell_race.top := tb
l16_doorbell_race.seed := 1
l16_doorbell_race.args := +test=doorbell_race
l16_doorbell_race.random := lup_top

TESTS += top_halt_cause_race fr1_halt_cause_race l16_halt_cause_race
top_halt_cause_race.f := dv/tb/tb_fr2.f
top_halt_cause_race.top := tb
top_halt_cause_race.seed := 1
top_halt_cause_race.args := +test=halt_cause_race
top_halt_cause_race.random := lup_top
fr1_halt_cause_race.f := dv/tb/tb_fr1.f
fr1_halt_cause_race.top := tb
fr1_halt_cause_race.seed := 1
fr1_halt_cause_race.args := +test=halt_cause_race
fr1_halt_cause_race.random := lup_top
l16_halt_cause_race.f := dv/tb/tb_l16.f
l16_halt_cause_race.top := tb
l16_halt_cause_race.seed := 1
l16_halt_cause_race.args := +test=halt_cause_race
l16_halt_cause_race.random := lup_top

TESTS += top_cq_full_race fr1_cq_full_race l16_cq_full_race
top_cq_full_race.f := dv/tb/tb_fr2.f
top_cq_full_race.top := tb
top_cq_full_race.seed := 1
top_cq_full_race.args := +test=cq_full_race
top_cq_full_race.random := lup_top
fr1_cq_full_race.f := dv/tb/tb_fr1.f
fr1_cq_full_race.top := tb
fr1_cq_full_race.seed := 1
fr1_cq_full_race.args := +test=cq_full_race
fr1_cq_full_race.random := lup_top
l16_cq_full_race.f := dv/tb/tb_l16.f
l16_cq_full_race.top := tb
l16_cq_full_race.seed := 1
l16_cq_full_race.args := +test=cq_full_race
l16_cq_full_race.random := lup_top

TESTS += top_cq_hold_wdog fr1_cq_hold_wdog l16_cq_hold_wdog
top_cq_hold_wdog.f := dv/tb/tb_fr2.f
top_cq_hold_wdog.top := tb
top_cq_hold_wdog.seed := 1
top_cq_hold_wdog.args := +test=cq_hold_wdog
top_cq_hold_wdog.random := lup_top
fr1_cq_hold_wdog.f := dv/tb/tb_fr1.f
fr1_cq_hold_wdog.top := tb
fr1_cq_hold_wdog.seed := 1
fr1_cq_hold_wdog.args := +test=cq_hold_wdog
fr1_cq_hold_wdog.random := lup_top
l16_cq_hold_wdog.f := dv/tb/tb_l16.f
l16_cq_hold_wdog.top := tb
l16_cq_hold_wdog.seed := 1
l16_cq_hold_wdog.args := +test=cq_hold_wdog
l16_cq_hold_wdog.random := lup_top

TESTS += top_status_fields fr1_status_fields l16_status_fields
top_status_fields.f := dv/tb/tb_fr2.f
top_status_fields.top := tb
top_status_fields.seed := 1
top_status_fields.args := +test=status_fields
top_status_fields.random := lup_top
fr1_status_fields.f := dv/tb/tb_fr1.f
fr1_status_fields.top := tb
fr1_status_fields.seed := 1
fr1_status_fields.args := +test=status_fields
fr1_status_fields.random := lup_top
l16_status_fields.f := dv/tb/tb_l16.f
l16_status_fields.top := tb
l16_status_fields.seed := 1
l16_status_fields.args := +test=status_fields
l16_status_fields.random := lup_top

TESTS += top_enable_at_halt fr1_enable_at_halt l16_enable_at_halt
top_enable_at_halt.f := dv/tb/tb_fr2.f
top_enable_at_halt.top := tb
top_enable_at_halt.seed := 1
top_enable_at_halt.args := +test=enable_at_halt
top_enable_at_halt.random := lup_top
fr1_enable_at_halt.f := dv/tb/tb_fr1.f
fr1_enable_at_halt.top := tb
fr1_enable_at_halt.seed := 1
fr1_enable_at_halt.args := +test=enable_at_halt
fr1_enable_at_halt.random := lup_top
l16_enable_at_halt.f := dv/tb/tb_l16.f
l16_enable_at_halt.top := tb
l16_enable_at_halt.seed := 1
l16_enable_at_halt.args := +test=enable_at_halt
l16_enable_at_halt.random := lup_top

# known issue until it is run in Verilator from a random start
KNOWN_ISSUES += l16_wdog_rule
TESTS += top_wdog_rule fr1_wdog_rule
top_wdog_rule.f := dv/tb/tb_fr2.f
top_wdog_rule.top := tb
top_wdog_rule.seed := 1
top_wdog_rule.args := +test=wdog_rule +timeout=600000
top_wdog_rule.random := lup_top
fr1_wdog_rule.f := dv/tb/tb_fr1.f
fr1_wdog_rule.top := tb
fr1_wdog_rule.seed := 1
fr1_wdog_rule.args := +test=wdog_rule +timeout=600000
fr1_wdog_rule.random := lup_top
l16_wdog_rule.f := dv/tb/tb_l16.f
l16_wdog_rule.top := tb
l16_wdog_rule.seed := 1
l16_wdog_rule.args := +test=wdog_rule +timeout=600000
l16_wdog_rule.random := lup_top

# write error responses at the first, a middle and the last LLR chunk of a job, and in both
# slots at once. In the FR1 build it is the only directed test of CI's coverage that hits
# write_error_c and cpl_write_error_c.
TESTS += top_write_error_bursts fr1_write_error_bursts l16_write_error_bursts
top_write_error_bursts.f := dv/tb/tb_fr2.f
top_write_error_bursts.top := tb
top_write_error_bursts.seed := 1
top_write_error_bursts.args := +test=write_error_bursts
top_write_error_bursts.random :=
fr1_write_error_bursts.f := dv/tb/tb_fr1.f
fr1_write_error_bursts.top := tb
fr1_write_error_bursts.seed := 1
fr1_write_error_bursts.args := +test=write_error_bursts
fr1_write_error_bursts.random :=
l16_write_error_bursts.f := dv/tb/tb_l16.f
l16_write_error_bursts.top := tb
l16_write_error_bursts.seed := 1
l16_write_error_bursts.args := +test=write_error_bursts
l16_write_error_bursts.random :=

# a pair of users that the format does not resolve beside an independent user, in every build:
# equal channels at N0 0, 256 and 1016, then paths 1e-4 apart in sin(angle), without and with
# priors
TESTS += top_unresolved_pair fr1_unresolved_pair l16_unresolved_pair
TESTS += top_soft_unresolved_pair fr1_soft_unresolved_pair l16_soft_unresolved_pair
top_unresolved_pair.f := dv/tb/tb_fr2.f
top_unresolved_pair.top := tb
top_unresolved_pair.seed := 1
top_unresolved_pair.args := +test=unresolved_pair
top_unresolved_pair.random :=
fr1_unresolved_pair.f := dv/tb/tb_fr1.f
fr1_unresolved_pair.top := tb
fr1_unresolved_pair.seed := 1
fr1_unresolved_pair.args := +test=unresolved_pair
fr1_unresolved_pair.random :=
l16_unresolved_pair.f := dv/tb/tb_l16.f
l16_unresolved_pair.top := tb
l16_unresolved_pair.seed := 1
l16_unresolved_pair.args := +test=unresolved_pair
l16_unresolved_pair.random :=
top_soft_unresolved_pair.f := dv/tb/tb_fr2.f
top_soft_unresolved_pair.top := tb
top_soft_unresolved_pair.seed := 1
top_soft_unresolved_pair.args := +test=soft_unresolved_pair
top_soft_unresolved_pair.random :=
fr1_soft_unresolved_pair.f := dv/tb/tb_fr1.f
fr1_soft_unresolved_pair.top := tb
fr1_soft_unresolved_pair.seed := 1
fr1_soft_unresolved_pair.args := +test=soft_unresolved_pair
fr1_soft_unresolved_pair.random :=
l16_soft_unresolved_pair.f := dv/tb/tb_l16.f
l16_soft_unresolved_pair.top := tb
l16_soft_unresolved_pair.seed := 1
l16_soft_unresolved_pair.args := +test=soft_unresolved_pair
l16_soft_unresolved_pair.random :=

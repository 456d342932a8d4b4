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

TESTS += bpu_1
bpu_1.f := dv/unit/bpu/test.f
bpu_1.top := tb
bpu_1.seed := 1
bpu_1.args := +seed=1
bpu_1.random := lup_bpu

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

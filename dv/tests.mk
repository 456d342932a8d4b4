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

# Cell conservation over the buffer manager, reorder engine and queue manager at 8 cells, 4 flows,
# 2 contexts, 2 slices and a 4-number window
#
# bmc: CellsConserved and HeldWithinReorder, bounded to 22 steps from reset. The harness
#   plays the ingress (pops cells, links them, sends descriptors and packet info, or returns a
#   chain as a LENGTH drop) and the egress (dequeues from a list that has packets and returns the
#   chain). The units' own assertions are removed, because their unit proofs and testbenches
#   check them and they slow every step here.
# cover: every cover is reached within the bmc depth (see README.rst).

[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 23
cover: mode cover
vcd off
cover: depth 23

[engines]
smtbmc bitwuzla

[script]
read_slang --single-unit -D GK_RAM_FLOP_MAX_BITS=1048576 -D SYNTHESIS -D GK_NUM_SLICES=2 -D GK_NUM_FLOWS=4 -D GK_NUM_CONTEXTS=2 -D GK_NUM_CELLS=8 -D GK_WINDOW=4 gk_formal_rtl.svh gk_pkg.sv gk_ram_pkg.sv gk_ram_1rw.sv gk_ram_1r1w.sv gk_bufmgr_pkg.sv gk_bufmgr_linkq.sv gk_bufmgr.sv gk_reorder_pkg.sv gk_reorder_scan.sv gk_reorder_decide.sv gk_reorder_relq.sv gk_reorder.sv gk_qmgr_pkg.sv gk_qmgr.sv gk_formal_props.svh gk_cells_props.sv gk_cells_formal.sv --top gk_cells_formal
prep -top gk_cells_formal
chformal -assert -remove gk_bufmgr gk_reorder gk_qmgr

[files]
../gk_formal_rtl.svh
../gk_formal_props.svh
../../rtl/common/gk_assert.svh
../../rtl/common/gk_pkg.sv
../../rtl/common/gk_ram_pkg.sv
../../rtl/common/gk_ram_1rw.sv
../../rtl/common/gk_ram_1r1w.sv
../../rtl/bufmgr/gk_bufmgr_pkg.sv
../../rtl/bufmgr/gk_bufmgr_linkq.sv
../../rtl/bufmgr/gk_bufmgr.sv
../../rtl/reorder/gk_reorder_pkg.sv
../../rtl/reorder/gk_reorder_scan.sv
../../rtl/reorder/gk_reorder_decide.sv
../../rtl/reorder/gk_reorder_relq.sv
../../rtl/reorder/gk_reorder.sv
../../rtl/qmgr/gk_qmgr_pkg.sv
../../rtl/qmgr/gk_qmgr.sv
gk_cells_props.sv
gk_cells_formal.sv

# Reorder engine release order at 2 contexts, 8 cells and a 4-number window
#
# bmc: ReleaseSerialOrder and the packet tracking checks, bounded to 18 steps from reset on
#   gk_reorder with its input FIFO, row RAM read-modify-write pipeline and forwarding, the held-cell
#   counters and the release queue. Descriptors, timer events, REORDER_EN, HELD_CAP, TIMEOUT_TICKS
#   and the tick are free inputs. The unit's GK_ASSERT checks are left out because Yosys reads no
#   implication, and drop_fifo_overflow is removed because it alone keeps the drop FIFO's stamps
#   in the model.
# cover: every cover is reached within the bmc depth (see README.rst).

[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 18
cover: mode cover
vcd off
cover: depth 18

[engines]
smtbmc bitwuzla

[script]
read_slang --single-unit -D GK_RAM_FLOP_MAX_BITS=1048576 -D SYNTHESIS -D GK_NUM_SLICES=2 -D GK_NUM_FLOWS=4 -D GK_NUM_CONTEXTS=2 -D GK_NUM_CELLS=8 -D GK_WINDOW=4 gk_formal_rtl.svh gk_pkg.sv gk_ram_pkg.sv gk_ram_1r1w.sv gk_reorder_pkg.sv gk_reorder_scan.sv gk_reorder_decide.sv gk_reorder_relq.sv gk_reorder.sv gk_formal_props.svh gk_reorder_order_props.sv gk_reorder_formal.sv --top gk_reorder_formal
prep -top gk_reorder_formal
chformal -remove gk_reorder_formal/u_dut.drop_fifo_overflow

[files]
../gk_formal_rtl.svh
../gk_formal_props.svh
../../rtl/common/gk_assert.svh
../../rtl/common/gk_pkg.sv
../../rtl/common/gk_ram_pkg.sv
../../rtl/common/gk_ram_1r1w.sv
../../rtl/reorder/gk_reorder_pkg.sv
../../rtl/reorder/gk_reorder_scan.sv
../../rtl/reorder/gk_reorder_decide.sv
../../rtl/reorder/gk_reorder_relq.sv
../../rtl/reorder/gk_reorder.sv
gk_reorder_order_props.sv
gk_reorder_formal.sv

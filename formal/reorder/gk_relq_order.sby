# Release queue order at 8 cells and a 4-number window
#
# prove: unbounded by k-induction. Every handle of a job leaves the queue once, and never ahead of a
#   handle that entered before it, in an earlier job or lower in the same job. gk_relq_props keeps
#   the reference queue and the invariants, and is bound into the queue as in simulation.
# cover: a full queue, a handle leaving with a later one behind it, and a read of the tail copy.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang --single-unit -D GK_RAM_FLOP_MAX_BITS=1048576 -D SYNTHESIS -D GK_NUM_SLICES=2 -D GK_NUM_FLOWS=4 -D GK_NUM_CONTEXTS=2 -D GK_NUM_CELLS=8 -D GK_WINDOW=4 gk_formal_rtl.svh gk_pkg.sv gk_ram_pkg.sv gk_ram_1r1w.sv gk_reorder_pkg.sv gk_reorder_relq.sv gk_formal_props.svh gk_relq_props.sv gk_relq_bind.sv gk_relq_formal.sv --top gk_relq_formal
prep -top gk_relq_formal

[files]
../gk_formal_rtl.svh
../gk_formal_props.svh
../../rtl/common/gk_assert.svh
../../rtl/common/gk_pkg.sv
../../rtl/common/gk_ram_pkg.sv
../../rtl/common/gk_ram_1r1w.sv
../../rtl/reorder/gk_reorder_pkg.sv
../../rtl/reorder/gk_reorder_relq.sv
gk_relq_props.sv
gk_relq_bind.sv
gk_relq_formal.sv

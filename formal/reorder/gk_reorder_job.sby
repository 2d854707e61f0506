# Reorder decision order at 2 contexts, 8 cells and a 4-number window
#
# prove: k-induction. Each context's decisions release numbers once, in serial order or as a
#   first forward behind the sync number, with the rules of ReleaseSerialOrder applied to the
#   release jobs as the decision stage writes them. The row, pipeline, input FIFO and cell checks
#   in the harness are the invariants the induction needs, each proved with it. The induction
#   step does not return within an hour on this machine, so this proof runs under make
#   formal-long, outside CI, and fails there until it closes (see README.rst).

[tasks]
prove

[options]
prove: mode prove
prove: depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang --single-unit -D GK_RAM_FLOP_MAX_BITS=1048576 -D SYNTHESIS -D GK_NUM_SLICES=2 -D GK_NUM_FLOWS=4 -D GK_NUM_CONTEXTS=2 -D GK_NUM_CELLS=8 -D GK_WINDOW=4 gk_formal_rtl.svh gk_pkg.sv gk_ram_pkg.sv gk_ram_1r1w.sv gk_reorder_pkg.sv gk_reorder_scan.sv gk_reorder_decide.sv gk_reorder_relq.sv gk_reorder.sv gk_formal_props.svh gk_reorder_job_formal.sv --top gk_reorder_job_formal
prep -top gk_reorder_job_formal
chformal -remove gk_reorder_job_formal/u_dut.drop_fifo_overflow gk_reorder_job_formal/u_dut.splice_fifo_overflow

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
gk_reorder_job_formal.sv

[options]
mode bmc
depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang --extern-modules -DGK_NUM_SLICES=8 -DGK_NUM_FLOWS=1024 -DGK_NUM_CONTEXTS=64 -DGK_NUM_CELLS=1024 -DSYNTHESIS gk_pkg.sv gk_reorder_pkg.sv gk_reorder_scan.sv gk_reorder_decide.sv fv_reorder_class.sv --top fv_reorder_class
prep -top fv_reorder_class

[files]
../../rtl/common/gk_pkg.sv
../../rtl/common/gk_assert.svh
../../rtl/reorder/gk_reorder_pkg.sv
../../rtl/reorder/gk_reorder_scan.sv
../../rtl/reorder/gk_reorder_decide.sv
fv_reorder_class.sv

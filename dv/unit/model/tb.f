-F ../../../rtl/common/common.f
+incdir+../../model
../../tb/gk_txn_pkg.sv
../../model/gk_model_pkg.sv
../../model/tb_model.sv

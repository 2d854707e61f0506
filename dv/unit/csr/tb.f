-F ../../../rtl/common/common.f
-F ../../../rtl/csr/csr.f
tb_csr.sv

gk_ingress_parse.sv
gk_ingress_write.sv
gk_ingress_adm.sv
gk_ingress_drop.sv
gk_ingress.sv

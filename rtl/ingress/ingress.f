gk_ingress_parse.sv
gk_ingress_write.sv
gk_ingress.sv

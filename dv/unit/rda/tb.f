tb_rda.sv

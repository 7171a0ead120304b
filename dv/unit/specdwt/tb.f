tb_specdwt.sv

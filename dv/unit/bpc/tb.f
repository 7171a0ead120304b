tb_bpc.sv

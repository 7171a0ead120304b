tb_pack.sv

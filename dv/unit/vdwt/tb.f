tb_vdwt.sv

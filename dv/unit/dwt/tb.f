tb_dwt.sv

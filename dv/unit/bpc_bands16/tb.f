../bpc/tb_bpc.sv
tb_bpc_bands16.sv

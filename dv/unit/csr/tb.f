tb_csr.sv

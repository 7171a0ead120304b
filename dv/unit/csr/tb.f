+incdir+.
tb_csr_archive.sv
tb_csr.sv

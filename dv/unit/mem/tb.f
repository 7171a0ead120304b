+incdir+.
../../common/ith_axi_mem_model.sv
tb_mem.sv

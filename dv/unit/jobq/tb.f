+incdir+../mem
../../common/ith_axi_mem_model.sv
tb_jobq.sv

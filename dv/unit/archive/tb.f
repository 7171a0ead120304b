+incdir+../top
../../common/ith_axi_mem_model.sv
../top/tb_top_axil.sv
../top/tb_top_axi_monitor.sv
tb_archive_lanes.sv
tb_archive.sv

+incdir+.
../../common/ith_axi_mem_model.sv
tb_top_sensor.sv
tb_top_axil.sv
tb_top_axi_monitor.sv
tb_top_lanes.sv
tb_top_occupancy.sv
tb_top.sv

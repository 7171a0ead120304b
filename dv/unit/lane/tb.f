tb_lane.sv

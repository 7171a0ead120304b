tb_hdwt.sv

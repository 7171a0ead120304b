+incdir+../../common
tb_hdwt.sv

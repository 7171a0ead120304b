+incdir+../../common
tb_vdwt.sv

+incdir+../../common
tb_dwt.sv

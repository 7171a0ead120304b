+incdir+.
tb_pack_archive.sv
tb_pack.sv

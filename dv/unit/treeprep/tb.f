tb_treeprep.sv

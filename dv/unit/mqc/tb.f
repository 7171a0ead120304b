tb_mqc.sv

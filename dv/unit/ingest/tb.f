tb_ingest.sv

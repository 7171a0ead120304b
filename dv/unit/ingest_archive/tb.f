tb_ingest_archive.sv

-F ith_prims.f
ith_ingest_pkg.sv
ith_ingest_arb.sv
ith_ingest_errq.sv
ith_ingest_stats.sv
ith_ingest_frame.sv
ith_ingest_port.sv
ith_ingest_merge.sv
ith_ingest_stage_wr.sv
ith_ingest_stage_rd.sv
ith_ingest.sv

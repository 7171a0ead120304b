-F ith_prims.f
ith_jobq_pkg.sv
ith_jobq_fetch.sv
ith_jobq_source.sv
ith_jobq_record.sv
ith_jobq_queue.sv
ith_jobq.sv

-F ith_core.f
ith_archive_top.sv

-F ith_core.f
ith_payload_top.sv

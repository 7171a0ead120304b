-F ../top/tb.f
tb_top_reduced.sv

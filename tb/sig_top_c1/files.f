-f tb/sig_top/files.f
tb/sig_top_c1/tb_sig_top_c1.sv

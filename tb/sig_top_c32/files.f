-f tb/sig_top/files.f
tb/sig_top_c32/tb_sig_top_c32.sv

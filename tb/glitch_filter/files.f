rtl/km_pkg.sv
rtl/km_glitch_filter.sv
tb/glitch_filter/gf_model_pkg.sv
tb/glitch_filter/tb_glitch_filter.sv

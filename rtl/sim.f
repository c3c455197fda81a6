-f rtl/rtl.f
rtl/model/fakeram_256x128.sv

+incdir+rtl/include
rtl/crw_stb_fwd.v
rtl/crw_stb.v
dv/unit/crw_stb_tb.sv

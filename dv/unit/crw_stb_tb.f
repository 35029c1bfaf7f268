+incdir+rtl/include
+incdir+dv/checkers
rtl/crw_stb_fwd.v
rtl/crw_stb_fill.v
rtl/crw_stb_lane.v
rtl/crw_stb.v
dv/unit/crw_stb_tb.sv
dv/checkers/crw_stb_chk.sv
formal/crw_stb_props.sv

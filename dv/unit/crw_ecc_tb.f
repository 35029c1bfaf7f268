+incdir+rtl/include
+incdir+dv/checkers
rtl/crw_ecc.v
dv/unit/crw_ecc_tb.sv
dv/checkers/crw_ecc_chk.sv

+incdir+rtl/include
+incdir+dv/checkers
rtl/crw_mpu.v
dv/unit/crw_mpu_tb.sv
dv/checkers/crw_mpu_chk.sv

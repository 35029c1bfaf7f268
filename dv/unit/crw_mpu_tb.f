+incdir+rtl/include
rtl/crw_mpu.v
dv/unit/crw_mpu_tb.sv

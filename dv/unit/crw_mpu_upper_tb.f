+incdir+rtl/include
+incdir+dv/checkers
+incdir+dv/tb
+incdir+formal
+define+CRW_MPU_UPPER_ENTRIES
rtl/crw_mpu_pick.v
rtl/crw_mpu_match.v
rtl/crw_mpu_rules.v
rtl/crw_mpu.v
dv/unit/crw_mpu_tb.sv
dv/checkers/crw_mpu_chk.sv
formal/crw_mpu_props.sv

+incdir+rtl/include
+incdir+dv/tb
+define+CRW_TB_GATE
dv/gate/RM_IHPSG13_1P_4096x16_c3_bm_bist.sv
dv/gate/RM_IHPSG13_1P_4096x8_c3_bm_bist.sv
dv/tb/crw_hart_if.sv
dv/tb/crw_axi_if.sv
dv/tb/crw_tb_pkg.sv
dv/tb/crw_tb.sv

-f rtl/crw_rtl.f
-f dv/checkers/crw_checkers.f
-f formal/crw_props.f
+incdir+dv/tb
+define+CRW_TB_BACKDOOR
dv/tb/crw_hart_if.sv
dv/tb/crw_axi_if.sv
dv/tb/crw_tb_pkg.sv
dv/tb/crw_tb.sv

+incdir+rtl/include
+incdir+dv/checkers
+incdir+dv/tb
rtl/crw_axs_agen.v
rtl/crw_axs.v
dv/tb/crw_axi_if.sv
dv/unit/crw_axs_tb.sv
dv/checkers/crw_axs_chk.sv
formal/crw_axs_props.sv

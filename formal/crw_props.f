+incdir+dv/checkers
+incdir+formal
formal/crw_bxb_props.sv
formal/crw_bank_props.sv
formal/crw_amo_props.sv
formal/crw_stb_props.sv
formal/crw_axs_props.sv
formal/crw_ldq_props.sv
formal/crw_mpu_props.sv

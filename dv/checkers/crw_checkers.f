+incdir+dv/checkers
dv/checkers/crw_agu_chk.sv
dv/checkers/crw_amo_chk.sv
dv/checkers/crw_axs_chk.sv
dv/checkers/crw_bank_chk.sv
dv/checkers/crw_ram_chk.sv
dv/checkers/crw_bxb_chk.sv
dv/checkers/crw_ecc_chk.sv
dv/checkers/crw_ldq_chk.sv
dv/checkers/crw_mpu_chk.sv
dv/checkers/crw_ord_chk.sv
dv/checkers/crw_stb_chk.sv
dv/checkers/crw_wb_chk.sv
dv/checkers/crw_top_chk.sv

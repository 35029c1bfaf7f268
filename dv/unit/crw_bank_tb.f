+incdir+rtl/include
+incdir+dv/checkers
rtl/crw_ecc_enc.v
rtl/crw_ecc_dec.v
rtl/crw_ram_4096x39.v
rtl/crw_amo_alu.v
rtl/crw_bank.v
dv/unit/crw_bank_tb.sv
dv/checkers/crw_bank_chk.sv
formal/crw_bank_props.sv

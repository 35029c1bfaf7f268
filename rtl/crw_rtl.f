+incdir+rtl/include
rtl/crw_rst_sync.v
rtl/crw_ram_4096x39.v
rtl/crw_ecc_enc.v
rtl/crw_ecc_dec.v
rtl/crw_amo_alu.v
rtl/crw_bank.v
rtl/crw_amo.v
rtl/crw_bxb.v
rtl/crw_ecc.v
rtl/crw_axs_agen.v
rtl/crw_axs.v
rtl/crw_mpu_pick.v
rtl/crw_mpu_match.v
rtl/crw_mpu_rules.v
rtl/crw_mpu.v
rtl/crw_wb.v
rtl/crw_stb_fwd.v
rtl/crw_stb_fill.v
rtl/crw_stb_lane.v
rtl/crw_stb.v
rtl/crw_agu.v
rtl/crw_ldq.v
rtl/crw_ord.v
rtl/crw_hart.v
rtl/crw_top.v

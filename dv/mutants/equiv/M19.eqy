# ============================================================================
# M19.eqy : equivalence of mutant M19 with the PMP checker
# ============================================================================
# The default write permission is read only when an entry matches, so the
# decision nets are left unmatched and proved from the match vector.

[gold]
read_verilog -sv -I rtl/include rtl/crw_mpu_pick.v rtl/crw_mpu_match.v
read_verilog -sv -I rtl/include rtl/crw_mpu_rules.v rtl/crw_mpu.v
prep -top crw_mpu

[gate]
read_verilog -sv -I @GATE@/rtl/include @GATE@/rtl/crw_mpu_pick.v @GATE@/rtl/crw_mpu_match.v
read_verilog -sv -I @GATE@/rtl/include @GATE@/rtl/crw_mpu_rules.v @GATE@/rtl/crw_mpu.v
prep -top crw_mpu

[strategy sat]
use sat
depth 5

[match crw_mpu]
gold-nomatch hit*
gate-nomatch hit*

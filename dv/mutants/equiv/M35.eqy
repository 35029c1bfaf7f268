# ============================================================================
# M35.eqy : equivalence of mutant M35 with the crossbar
# ============================================================================
# Every bit of a hart's store-lane hit vector is assigned in the bank loop
# after its default, so the default value is never read.

[gold]
read_verilog -sv -I rtl/include rtl/crw_bxb.v
prep -top crw_bxb

[gate]
read_verilog -sv -I @GATE@/rtl/include @GATE@/rtl/crw_bxb.v
prep -top crw_bxb

[strategy sat]
use sat
depth 5

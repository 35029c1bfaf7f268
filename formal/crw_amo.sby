# ============================================================================
# crw_amo.sby : Reservation, guard and AMO ALU proofs
# ============================================================================
#
# The prove task is a complete proof by k-induction of the reservations,
# guards and claims, with the second write of each hart free apart from the
# rules the crossbar keeps. The alu task proves the ALU of a write source against the
# instruction definitions for every input. It has no state, so depth 1 is
# the whole proof.

[tasks]
prove
alu

[options]
prove: mode prove
prove: depth 4
alu: mode bmc
alu: depth 1

[engines]
prove: smtbmc yices
alu: smtbmc bitwuzla

[script]
prove: read_slang -I include crw_amo.v crw_amo_formal.sv --top crw_amo_formal
prove: prep -top crw_amo_formal
alu: read_slang -I include crw_amo_alu.v crw_amo_alu_formal.sv --top crw_amo_alu_formal
alu: prep -top crw_amo_alu_formal

[files]
include/crw_geometry.vh ../rtl/include/crw_geometry.vh
include/crw_ops.vh      ../rtl/include/crw_ops.vh
crw_amo.v               ../rtl/crw_amo.v
crw_amo_alu.v           ../rtl/crw_amo_alu.v
crw_amo_formal.sv
crw_amo_alu_formal.sv

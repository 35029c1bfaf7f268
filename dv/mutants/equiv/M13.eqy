# ============================================================================
# M13.eqy : equivalence of mutant M13 with the crossbar
# ============================================================================
# The word select of a hart load is read only for a bank that load won, and a
# bank grants only an agent that requests it. The offer, arbitration and
# request nets are left unmatched so the proof runs from the ports and state.

[gold]
read_verilog -sv -I rtl/include rtl/crw_bxb.v
prep -top crw_bxb

[gate]
read_verilog -sv -I @GATE@/rtl/include @GATE@/rtl/crw_bxb.v
prep -top crw_bxb

[strategy sat]
use sat
depth 5

[match crw_bxb]
gold-nomatch ld_hit*
gate-nomatch ld_hit*
gold-nomatch ld_word*
gate-nomatch ld_word*
gold-nomatch st_hit*
gate-nomatch st_hit*
gold-nomatch st_first*
gate-nomatch st_first*
gold-nomatch agent_req*
gate-nomatch agent_req*
gold-nomatch bank_gnt*
gate-nomatch bank_gnt*
gold-nomatch ld_won*
gate-nomatch ld_won*
gold-nomatch st_won*
gate-nomatch st_won*
gold-nomatch dma_hit*
gate-nomatch dma_hit*
gold-nomatch dma_won*
gate-nomatch dma_won*
gold-nomatch ld_gnt_d*
gate-nomatch ld_gnt_d*
gold-nomatch st_gnt_d*
gate-nomatch st_gnt_d*
gold-nomatch dma_gnt_d*
gate-nomatch dma_gnt_d*
gold-nomatch ret_code_d*
gate-nomatch ret_code_d*
gold-nomatch ret_valid_d*
gate-nomatch ret_valid_d*
gold-nomatch bank_req_d*
gate-nomatch bank_req_d*
gold-nomatch bank_we_d*
gate-nomatch bank_we_d*
gold-nomatch bank_rmw_d*
gate-nomatch bank_rmw_d*
gold-nomatch bank_row_d*
gate-nomatch bank_row_d*
gold-nomatch bank_wdata_d*
gate-nomatch bank_wdata_d*
gold-nomatch bank_wmask_d*
gate-nomatch bank_wmask_d*
gold-nomatch bank_func_d*
gate-nomatch bank_func_d*
gold-nomatch rr_ptr_d*
gate-nomatch rr_ptr_d*
gold-nomatch p_round_robin.*
gate-nomatch p_round_robin.*
gold-nomatch p_offer.*
gate-nomatch p_offer.*
gold-nomatch p_bank_request.*
gate-nomatch p_bank_request.*

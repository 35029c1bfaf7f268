# ============================================================================
# M14.eqy : equivalence of mutant M14 with the crossbar
# ============================================================================
# The return code of a bank is read only while its return valid is set, and
# every grant that sets the valid also writes the code. The return pipeline
# is left unmatched and proved by induction over its two stages.

[gold]
read_verilog -sv -I rtl/include rtl/crw_bxb.v
prep -top crw_bxb

[gate]
read_verilog -sv -I @GATE@/rtl/include @GATE@/rtl/crw_bxb.v
prep -top crw_bxb

[strategy sby]
use sby
depth 4
engine smtbmc yices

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
gold-nomatch ret_code_q*
gate-nomatch ret_code_q*
gold-nomatch ret_valid_q*
gate-nomatch ret_valid_q*

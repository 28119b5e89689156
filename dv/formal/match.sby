# =============================================================================
# match.sby : matcher and derandomizer proofs at four boards
# =============================================================================
# known-issue queue depth 6: k-induction at depth 4 to 8 still fails on unreachable states that meet every invariant of the harness, the bound of three requests is asserted in simulation by the matcher's checker
# known-issue wait depth 6: same harness as queue, the record wait of one cycle is asserted in simulation by the matcher's checker
[tasks]
queue
wait

[options]
mode prove
depth 4
timeout 170

[engines]
smtbmc yices

[script]
queue: read_slang -DFV_QUEUE -I. ctc_defs.vh ctc_ram_1r1w.v ctc_fv_ram_sp_free.v ctc_derand_store.v ctc_derand_slots.v ctc_derand_queue.v ctc_derand.v ctc_match.v ctc_fv_match.sv --top ctc_fv_match
wait: read_slang -DFV_WAIT -I. ctc_defs.vh ctc_ram_1r1w.v ctc_fv_ram_sp_free.v ctc_derand_store.v ctc_derand_slots.v ctc_derand_queue.v ctc_derand.v ctc_match.v ctc_fv_match.sv --top ctc_fv_match
hierarchy -top ctc_fv_match
proc
# No property depends on stored records or descriptors, so both RAMs of the
# derandomizer read free data
cutpoint ctc_fv_match/w:*u_store.o_rdata
cutpoint ctc_fv_match/w:*u_desc.o_rdata
prep -flatten -top ctc_fv_match
memory_map
opt -fast

[files]
../../rtl/ctc_defs.vh
../../rtl/ctc_ram_1r1w.v
ctc_fv_ram_sp_free.v
../../rtl/ctc_derand_store.v
../../rtl/ctc_derand_slots.v
../../rtl/ctc_derand_queue.v
../../rtl/ctc_derand.v
../../rtl/ctc_match.v
ctc_fv_match.sv

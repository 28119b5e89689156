# =============================================================================
# match.sby : matcher and derandomizer proofs at four boards
# =============================================================================
[tasks]
queue
wait
hold

[options]
mode prove
queue: depth 18
wait: depth 8
hold: depth 18
timeout 170

[engines]
smtbmc yices

[script]
queue: read_slang -DFV_QUEUE -I. ctc_defs.vh ctc_fv_ram_sp_free.v ctc_ram_1r1w.v ctc_derand.v ctc_match.v ctc_fv_match.sv --top ctc_fv_match
wait: read_slang -DFV_WAIT -I. ctc_defs.vh ctc_fv_ram_sp_free.v ctc_ram_1r1w.v ctc_derand.v ctc_match.v ctc_fv_match.sv --top ctc_fv_match
hold: read_slang -DFV_HOLD -I. ctc_defs.vh ctc_fv_ram_sp_free.v ctc_ram_1r1w.v ctc_derand.v ctc_match.v ctc_fv_match.sv --top ctc_fv_match
prep -flatten -top ctc_fv_match
memory_map
opt -fast

[files]
../../rtl/ctc_defs.vh
../../rtl/ctc_ram_1r1w.v
../../rtl/ctc_derand.v
../../rtl/ctc_match.v
ctc_fv_ram_sp_free.v
ctc_fv_match.sv

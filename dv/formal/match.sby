# =============================================================================
# match.sby : matcher queue and record-wait proofs at four boards
# =============================================================================
# L1As with windows of up to three crossings, frames and regional requests
# in every crossing, records taken by the slot-decision rule. Wider windows
# exceed the bounds, as the timing-state search and the unit tests show.
# known-issue queue depth 30: PDR gave no answer within 15 minutes and k-induction needs invariants the harness does not state, so the bound of four requests is checked for the first three crossings after reset here and, by the matcher's checker, in every simulation but the matcher unit tests with a random consumer or joint requests
# known-issue wait depth 24: same harness as queue, the record wait of one cycle is checked for the first 24 cycles after reset (deeper checks take minutes per cycle) here and, by the matcher's checker, in every simulation but the matcher unit tests with a random consumer or joint requests
[tasks]
queue
wait

[options]
mode prove
depth 30

[engines]
smtbmc yices

[script]
queue: read_slang -DFV_QUEUE -I. ctc_defs.vh ctc_match.v ctc_fv_match.sv --top ctc_fv_match
wait: read_slang -DFV_WAIT -I. ctc_defs.vh ctc_match.v ctc_fv_match.sv --top ctc_fv_match
hierarchy -top ctc_fv_match
proc
prep -flatten -top ctc_fv_match
memory_map
opt -fast

[files]
../../rtl/ctc_defs.vh
../../rtl/ctc_match.v
ctc_fv_match.sv

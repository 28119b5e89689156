# =============================================================================
# r3.sby : regional readout proofs at four boards
# =============================================================================
# The harnesses see the derandomizer and the packer at their ports only, so
# no invariant inside a unit can be named and k-induction does not close.
# Each task runs as a bounded check from reset. The depth of buffers
# reaches the LOST flag of an R3 after one lost for a full buffer pool.
# known-issue buffers depth 35: open, bounded check from reset, R3s alone
# known-issue order depth 26: open, bounded check from reset, R3s alone
# known-issue mixed depth 20: open, bounded check from reset, with L1As and stream requests
# known-issue packets depth 20: open, bounded check from reset
# known-issue wait depth 20: open, bounded check from reset

[tasks]
buffers
order
mixed
packets
wait

[options]
mode prove
buffers: depth 35
order: depth 26
mixed: depth 20
packets: depth 20
wait: depth 20
timeout 1200
buffers: timeout 3600

[engines]
smtbmc bitwuzla

[script]
buffers: read_slang -DFV_OUTCOME -DFV_R3_ONLY -I. ctc_defs.vh ctc_ram_1r1w.v ctc_fv_ram_sp_free.v ctc_derand_store.v ctc_derand_slots.v ctc_derand_queue.v ctc_derand_refused.v ctc_derand.v ctc_fv_r3_derand.sv --top ctc_fv_r3_derand
order: read_slang -DFV_ORDER -DFV_R3_ONLY -I. ctc_defs.vh ctc_ram_1r1w.v ctc_fv_ram_sp_free.v ctc_derand_store.v ctc_derand_slots.v ctc_derand_queue.v ctc_derand_refused.v ctc_derand.v ctc_fv_r3_derand.sv --top ctc_fv_r3_derand
mixed: read_slang -DFV_OUTCOME -DFV_ORDER -I. ctc_defs.vh ctc_ram_1r1w.v ctc_fv_ram_sp_free.v ctc_derand_store.v ctc_derand_slots.v ctc_derand_queue.v ctc_derand_refused.v ctc_derand.v ctc_fv_r3_derand.sv --top ctc_fv_r3_derand
packets: read_slang -DFV_PACKETS -I. ctc_defs.vh ctc_pack.v ctc_fv_r3_pack.sv --top ctc_fv_r3_pack
wait: read_slang -DFV_WAIT -I. ctc_defs.vh ctc_pack.v ctc_fv_r3_pack.sv --top ctc_fv_r3_pack
buffers: prep -top ctc_fv_r3_derand
order: prep -top ctc_fv_r3_derand
mixed: prep -top ctc_fv_r3_derand
packets: prep -top ctc_fv_r3_pack
wait: prep -top ctc_fv_r3_pack

[files]
../../rtl/ctc_defs.vh
../../rtl/ctc_ram_1r1w.v
../../rtl/ctc_derand_store.v
../../rtl/ctc_derand_slots.v
../../rtl/ctc_derand_queue.v
../../rtl/ctc_derand_refused.v
../../rtl/ctc_derand.v
../../rtl/ctc_pack.v
ctc_fv_r3_derand.sv
ctc_fv_r3_pack.sv
ctc_fv_ram_sp_free.v

# =============================================================================
# r3_faults.sby : regional readout proofs on planted faults
# =============================================================================
# Deliberate test bugs of dv/formal/ctc_fv_r3_faults.sv, never run by the
# proof target. Every task must end in a counterexample.

[tasks]
no_lost_flag
no_lost_count
dropped
same_buffer
packet_late
packet_strict
mask_bit
wrong_release

[options]
mode bmc
no_lost_flag: depth 35
no_lost_count: depth 35
dropped: depth 35
same_buffer: depth 26
packet_late: depth 20
packet_strict: depth 20
mask_bit: depth 20
wrong_release: depth 20
timeout 300
no_lost_flag: timeout 480
# A trace of the full derandomizer takes minutes to write, and the failing
# step and assertion are in the log
vcd off

[engines]
smtbmc bitwuzla

[script]
no_lost_flag: read_slang -DFV_OUTCOME -DFV_R3_ONLY -DFV_FAULT=1 -I. ctc_defs.vh ctc_ram_1r1w.v ctc_fv_ram_sp_free.v ctc_derand_store.v ctc_derand_slots.v ctc_derand_queue.v ctc_derand_refused.v ctc_derand.v ctc_fv_r3_faults.sv ctc_fv_r3_derand.sv --top ctc_fv_r3_derand
no_lost_count: read_slang -DFV_OUTCOME -DFV_R3_ONLY -DFV_FAULT=2 -I. ctc_defs.vh ctc_ram_1r1w.v ctc_fv_ram_sp_free.v ctc_derand_store.v ctc_derand_slots.v ctc_derand_queue.v ctc_derand_refused.v ctc_derand.v ctc_fv_r3_faults.sv ctc_fv_r3_derand.sv --top ctc_fv_r3_derand
dropped: read_slang -DFV_OUTCOME -DFV_R3_ONLY -DFV_FAULT=3 -I. ctc_defs.vh ctc_ram_1r1w.v ctc_fv_ram_sp_free.v ctc_derand_store.v ctc_derand_slots.v ctc_derand_queue.v ctc_derand_refused.v ctc_derand.v ctc_fv_r3_faults.sv ctc_fv_r3_derand.sv --top ctc_fv_r3_derand
same_buffer: read_slang -DFV_ORDER -DFV_R3_ONLY -DFV_FAULT=4 -I. ctc_defs.vh ctc_ram_1r1w.v ctc_fv_ram_sp_free.v ctc_derand_store.v ctc_derand_slots.v ctc_derand_queue.v ctc_derand_refused.v ctc_derand.v ctc_fv_r3_faults.sv ctc_fv_r3_derand.sv --top ctc_fv_r3_derand
packet_late: read_slang -DFV_WAIT -DFV_FAULT=5 -I. ctc_defs.vh ctc_derand_store.v ctc_derand_slots.v ctc_derand_queue.v ctc_derand_refused.v ctc_derand.v ctc_ram_1r1w.v ctc_fv_ram_sp_free.v ctc_pack.v ctc_fv_r3_faults.sv ctc_fv_r3_pack.sv --top ctc_fv_r3_pack
packet_strict: read_slang -DFV_WAIT -DFV_FAULT=6 -I. ctc_defs.vh ctc_derand_store.v ctc_derand_slots.v ctc_derand_queue.v ctc_derand_refused.v ctc_derand.v ctc_ram_1r1w.v ctc_fv_ram_sp_free.v ctc_pack.v ctc_fv_r3_faults.sv ctc_fv_r3_pack.sv --top ctc_fv_r3_pack
mask_bit: read_slang -DFV_PACKETS -DFV_FAULT=7 -I. ctc_defs.vh ctc_derand_store.v ctc_derand_slots.v ctc_derand_queue.v ctc_derand_refused.v ctc_derand.v ctc_ram_1r1w.v ctc_fv_ram_sp_free.v ctc_pack.v ctc_fv_r3_faults.sv ctc_fv_r3_pack.sv --top ctc_fv_r3_pack
wrong_release: read_slang -DFV_PACKETS -DFV_FAULT=8 -I. ctc_defs.vh ctc_derand_store.v ctc_derand_slots.v ctc_derand_queue.v ctc_derand_refused.v ctc_derand.v ctc_ram_1r1w.v ctc_fv_ram_sp_free.v ctc_pack.v ctc_fv_r3_faults.sv ctc_fv_r3_pack.sv --top ctc_fv_r3_pack
no_lost_flag: prep -top ctc_fv_r3_derand
no_lost_count: prep -top ctc_fv_r3_derand
dropped: prep -top ctc_fv_r3_derand
same_buffer: prep -top ctc_fv_r3_derand
packet_late: prep -top ctc_fv_r3_pack
packet_strict: prep -top ctc_fv_r3_pack
mask_bit: prep -top ctc_fv_r3_pack
wrong_release: prep -top ctc_fv_r3_pack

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
ctc_fv_r3_faults.sv
ctc_fv_ram_sp_free.v

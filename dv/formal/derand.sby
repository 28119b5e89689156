# =============================================================================
# derand.sby : derandomizer proofs at four boards
# =============================================================================
[tasks]
order
stream
outcome
slots
count

[options]
mode prove
order: depth 2
stream: depth 2
outcome: depth 1
slots: depth 1
count: depth 1
order: timeout 170
stream: timeout 170
outcome: timeout 170
slots: timeout 170
count: timeout 170

[engines]
order: smtbmc boolector
stream: smtbmc bitwuzla
outcome: smtbmc boolector
slots: smtbmc --nomem bitwuzla
count: smtbmc boolector

[script]
order: read_slang -DFV_ORDER -I. ctc_defs.vh ctc_ram_1r1w.v ctc_derand_slots.v ctc_derand_queue.v ctc_derand.v ctc_fv_derand.sv --top ctc_fv_derand
stream: read_slang -DFV_STREAM -I. ctc_defs.vh ctc_ram_1r1w.v ctc_derand_slots.v ctc_derand_queue.v ctc_derand.v ctc_fv_derand.sv --top ctc_fv_derand
outcome: read_slang -DFV_OUTCOME -I. ctc_defs.vh ctc_ram_1r1w.v ctc_derand_slots.v ctc_derand_queue.v ctc_derand.v ctc_fv_derand.sv --top ctc_fv_derand
slots: read_slang -DFV_SLOTS -I. ctc_defs.vh ctc_ram_1r1w.v ctc_derand_slots.v ctc_derand_queue.v ctc_derand.v ctc_fv_derand.sv --top ctc_fv_derand
count: read_slang -DFV_COUNT -I. ctc_defs.vh ctc_ram_1r1w.v ctc_derand_slots.v ctc_derand_queue.v ctc_derand.v ctc_fv_derand.sv --top ctc_fv_derand
hierarchy -top ctc_fv_derand
proc
# No property depends on stored records, so the slot store reads free data
cutpoint ctc_fv_derand/w:*u_store.o_rdata
# The slot proof holds for any frame limit, so it leaves both limits free.
# The stream proof holds for any slot decision, so it leaves free whether a
# slot is available as well.
stream: cutpoint ctc_fv_derand/w:*u_slots.slot_available ctc_fv_derand/w:*u_slots.frame_room ctc_fv_derand/w:*u_slots.request_room
slots: cutpoint ctc_fv_derand/w:*u_slots.frame_room ctc_fv_derand/w:*u_slots.request_room
prep -top ctc_fv_derand

[files]
../../rtl/ctc_defs.vh
../../rtl/ctc_ram_1r1w.v
../../rtl/ctc_derand_slots.v
../../rtl/ctc_derand_queue.v
../../rtl/ctc_derand.v
ctc_fv_derand.sv

# =============================================================================
# derand.sby : derandomizer proofs at four boards
# =============================================================================
[tasks]
order
stream
outcome
slots
count
store

[options]
mode prove
order: depth 2
stream: depth 2
outcome: depth 1
slots: depth 1
count: depth 1
store: depth 4
order: timeout 1800
stream: timeout 480
outcome: timeout 480
slots: timeout 960
count: timeout 480
store: timeout 480

[engines]
order: smtbmc boolector
stream: smtbmc bitwuzla
outcome: smtbmc boolector
slots: smtbmc --nomem bitwuzla
count: smtbmc boolector
store: smtbmc boolector

[script]
order: read_slang -DFV_ORDER -I. ctc_defs.vh ctc_ram_1r1w.v ctc_fv_ram_sp_free.v ctc_derand_store.v ctc_derand_slots.v ctc_derand_queue.v ctc_derand_refused.v ctc_derand.v ctc_fv_derand.sv --top ctc_fv_derand
stream: read_slang -DFV_STREAM -I. ctc_defs.vh ctc_ram_1r1w.v ctc_fv_ram_sp_free.v ctc_derand_store.v ctc_derand_slots.v ctc_derand_queue.v ctc_derand_refused.v ctc_derand.v ctc_fv_derand.sv --top ctc_fv_derand
outcome: read_slang -DFV_OUTCOME -I. ctc_defs.vh ctc_ram_1r1w.v ctc_fv_ram_sp_free.v ctc_derand_store.v ctc_derand_slots.v ctc_derand_queue.v ctc_derand_refused.v ctc_derand.v ctc_fv_derand.sv --top ctc_fv_derand
slots: read_slang -DFV_SLOTS -I. ctc_defs.vh ctc_ram_1r1w.v ctc_fv_ram_sp_free.v ctc_derand_store.v ctc_derand_slots.v ctc_derand_queue.v ctc_derand_refused.v ctc_derand.v ctc_fv_derand.sv --top ctc_fv_derand
count: read_slang -DFV_COUNT -I. ctc_defs.vh ctc_ram_1r1w.v ctc_fv_ram_sp_free.v ctc_derand_store.v ctc_derand_slots.v ctc_derand_queue.v ctc_derand_refused.v ctc_derand.v ctc_fv_derand.sv --top ctc_fv_derand
# The store proof keeps the rows of the derandomizer and 8 data bits, since
# every data bit takes the same path
store: read_slang ctc_ram_sp.v ctc_derand_store.v ctc_fv_derand_store.sv --top ctc_fv_derand_store
~store: hierarchy -top ctc_fv_derand
store: hierarchy -top ctc_fv_derand_store
proc
# No property but the store's own depends on stored records, so the slot
# store reads free data from banks that hold none
~store: cutpoint ctc_fv_derand/w:*u_store.o_rdata
# The slot proof holds for any frame limit, so it leaves both limits free.
# The stream proof holds for any slot decision, so it leaves free whether a
# slot is available as well.
stream: cutpoint ctc_fv_derand/w:*u_slots.slot_available ctc_fv_derand/w:*u_slots.frame_room ctc_fv_derand/w:*u_slots.request_room
slots: cutpoint ctc_fv_derand/w:*u_slots.frame_room ctc_fv_derand/w:*u_slots.request_room
~store: prep -top ctc_fv_derand
store: prep -top ctc_fv_derand_store

[files]
../../rtl/ctc_defs.vh
../../rtl/ctc_ram_1r1w.v
../../rtl/ctc_ram_sp.v
../../rtl/ctc_derand_store.v
../../rtl/ctc_derand_slots.v
../../rtl/ctc_derand_queue.v
../../rtl/ctc_derand_refused.v
../../rtl/ctc_derand.v
ctc_fv_derand.sv
ctc_fv_derand_store.sv
ctc_fv_ram_sp_free.v

# =============================================================================
# stream.sby : stream request outcome and order at four boards
# =============================================================================
# Both tasks time out undecided. The induction needs invariants that tie
# the owed header count and the place of the watched request to the requests
# held in the matcher queue, the derandomizer's request and descriptor queues
# (a busy run holds many L1As) and the packer, and these are not written yet.
# Two limits of the checker stand in the way as well. The owed count and the
# lead of the watched request are 16 bits wide, but a stalled data port lets
# a busy run gather up to 2^32 L1As, so both counts can wrap. A run whose
# count has reached its limit drops further L1As (RUN_LOST) with neither a
# header nor a lost count, so every later request is seen out of place.
# Both states are reachable, and the induction can only close once the
# checker excludes or counts them.
# known-issue order: induction undecided at depth 24 within the time-out
# known-issue outcome: induction undecided at depth 24 within the time-out

[tasks]
order
outcome

[options]
mode prove
depth 24
timeout 170

[engines]
smtbmc --nomem bitwuzla

[script]
read_slang -I. ctc_defs.vh ctc_ram_1r1w.v ctc_match.v ctc_derand_slots.v ctc_derand_queue.v ctc_derand.v ctc_pack.v ctc_fv_stream.sv ctc_fv_stream_sva.sv --top ctc_fv_stream
prep -flatten -top ctc_fv_stream
order: chformal -remove *a_fv_stream_lost_* *a_fv_stream_once %u
outcome: chformal -remove *a_fv_stream_header_* *a_fv_stream_in_place *a_fv_stream_not_early %u
memory_map
opt -fast

[files]
../../rtl/ctc_defs.vh
../../rtl/ctc_ram_1r1w.v
../../rtl/ctc_match.v
../../rtl/ctc_derand_slots.v
../../rtl/ctc_derand_queue.v
../../rtl/ctc_derand.v
../../rtl/ctc_pack.v
ctc_fv_stream.sv
ctc_fv_stream_sva.sv

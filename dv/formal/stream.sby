# =============================================================================
# stream.sby : stream request outcome and order at four boards
# =============================================================================
# The property of these tasks is closed in parts instead. The
# derandomizer's stream proof (derand:stream) shows that descriptors leave
# in request order. A stream request given a slot leaves as exactly one
# frame descriptor carrying its frame number, a lost one leaves no
# descriptor, and the descriptor after any request's last is that of the
# next request that is not a lost frame. Its outcome proof (derand:outcome)
# shows that every stream request gets a slot or exactly one step of the
# lost count, never both. The
# packer's event proof (pack:events) shows one header 0 per L1ID of every
# descriptor and a frame header 0 with the frame number for every frame
# descriptor, in descriptor order. The matcher sends the records of its
# requests in release order (its order checker), so every request's last
# record reaches the derandomizer in turn. Together they give the property
# checked here: every stream request yields exactly one frame or one counted
# loss, in order with the L1A events. The composition holds without
# RUN_LOST, with every frame entering the descriptor queue below entry 112,
# and with the matcher's queue bounds, which match.sby proves on its own.
#
# Both tasks still time out undecided here. The induction needs invariants
# that tie the owed header count and the place of the watched request to the
# requests held in the matcher queue, the derandomizer's request and
# descriptor queues and the packer, and these are not written. The owed and
# ahead counts are 40 bits wide, so they no longer wrap, but a run whose
# count has reached its limit still drops further L1As (RUN_LOST) with
# neither a header nor a lost count, and the checker does not exclude it.
# known-issue order depth 12: induction undecided at depth 24 within the time-out, the property is proved in parts by derand:stream, derand:outcome and pack:events
# known-issue outcome depth 12: induction undecided at depth 24 within the time-out, the property is proved in parts by derand:stream, derand:outcome and pack:events

[tasks]
order
outcome

[options]
mode prove
depth 24
timeout 480

[engines]
smtbmc --nomem bitwuzla

[script]
read_slang -I. ctc_defs.vh ctc_ram_1r1w.v ctc_fv_ram_sp_free.v ctc_derand_store.v ctc_match.v ctc_derand_slots.v ctc_derand_queue.v ctc_derand_refused.v ctc_derand.v ctc_pack.v ctc_fv_stream.sv ctc_fv_stream_sva.sv --top ctc_fv_stream
prep -flatten -top ctc_fv_stream
order: chformal -remove *a_fv_stream_lost_* *a_fv_stream_once %u
outcome: chformal -remove *a_fv_stream_header_* *a_fv_stream_in_place *a_fv_stream_not_early %u
memory_map
opt -fast

[files]
../../rtl/ctc_defs.vh
../../rtl/ctc_ram_1r1w.v
ctc_fv_ram_sp_free.v
../../rtl/ctc_derand_store.v
../../rtl/ctc_match.v
../../rtl/ctc_derand_slots.v
../../rtl/ctc_derand_queue.v
../../rtl/ctc_derand_refused.v
../../rtl/ctc_derand.v
../../rtl/ctc_pack.v
ctc_fv_stream.sv
ctc_fv_stream_sva.sv

+incdir+rtl
rtl/ctc_ram_1r1w.v
rtl/ctc_ram_sp.v
rtl/ctc_match.v
rtl/ctc_derand_slots.v
rtl/ctc_derand_queue.v
rtl/ctc_derand_refused.v
rtl/ctc_derand_store.v
rtl/ctc_derand.v
rtl/ctc_pack.v
dv/formal/ctc_fv_stream.sv
dv/formal/ctc_fv_stream_sva.sv
dv/formal/tb_fv_stream.sv

+incdir+rtl
rtl/ctc_secded_enc.v
rtl/ctc_secded_dec.v
rtl/ctc_ram_sp.v
rtl/ctc_ram_1r1w.v
rtl/ctc_l1buf.v
rtl/ctc_match.v
rtl/ctc_derand_slots.v
rtl/ctc_derand_queue.v
rtl/ctc_derand_refused.v
rtl/ctc_derand_store.v
rtl/ctc_derand.v
rtl/ctc_pack.v
dv/sva/ctc_ram_sp_sva.sv
dv/sva/ctc_ram_1r1w_sva.sv
dv/sva/ctc_l1buf_sva.sv
dv/sva/ctc_match_sva.sv
dv/sva/ctc_derand_sva.sv
dv/sva/ctc_pack_sva.sv
dv/unit/common/tb_read_reset_cover.sv
dv/unit/match/tb_match.sv
dv/unit/match/tb_match_bind.sv

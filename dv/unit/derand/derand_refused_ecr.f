+incdir+rtl
rtl/ctc_ram_1r1w.v
rtl/ctc_ram_sp.v
rtl/ctc_derand_slots.v
rtl/ctc_derand_queue.v
rtl/ctc_derand_refused.v
rtl/ctc_derand_store.v
rtl/ctc_derand.v
rtl/ctc_pack.v
dv/sva/ctc_ram_sp_sva.sv
dv/sva/ctc_ram_1r1w_sva.sv
dv/sva/ctc_derand_sva.sv
dv/sva/ctc_pack_sva.sv
dv/unit/derand/tb_derand_refused_ecr.sv

-f dv/unit/derand/derand.f
dv/formal/ctc_fv_derand_sva.sv
dv/formal/ctc_fv_pack_sva.sv

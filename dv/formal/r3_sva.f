-f dv/unit/derand/derand.f
dv/sva/ctc_r3_sva.sv
dv/formal/ctc_fv_r3_bind.sv

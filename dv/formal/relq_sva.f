-f dv/unit/timing/tb.f
dv/formal/ctc_fv_relq_sva.sv

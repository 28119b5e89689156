+incdir+rtl
rtl/ctc_drift.v
dv/sva/ctc_drift_sva.sv
dv/unit/drift/tb_drift.sv

+incdir+rtl
rtl/ctc_timing_fsel.v
dv/sva/ctc_timing_fsel_sva.sv
dv/formal/tb_fv_fsel.sv

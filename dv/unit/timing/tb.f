-f dv/unit/timing/rtl.f
dv/sva/ctc_timing_sva.sv
dv/sva/ctc_timing_fsel_sva.sv
dv/unit/timing/tb_timing.sv

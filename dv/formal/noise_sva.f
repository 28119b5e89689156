+incdir+rtl
rtl/ctc_noise_count.v
rtl/ctc_noise_decide.v
rtl/ctc_noise.v
dv/sva/ctc_noise_sva.sv
dv/unit/noise/tb_noise.sv

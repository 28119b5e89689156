+incdir+rtl
rtl/ctc_noise_count.v
rtl/ctc_noise_decide.v
rtl/ctc_noise.v
dv/unit/noise/tb_noise.sv

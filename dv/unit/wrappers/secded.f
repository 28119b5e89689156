rtl/ctc_secded_enc.v
rtl/ctc_secded_dec.v
dv/unit/wrappers/tb_secded.sv

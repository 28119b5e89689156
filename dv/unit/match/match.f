+incdir+rtl
rtl/ctc_secded_enc.v
rtl/ctc_secded_dec.v
rtl/ctc_ram_sp.v
rtl/ctc_l1buf.v
rtl/ctc_match.v
dv/sva/ctc_ram_sp_sva.sv
dv/sva/ctc_l1buf_sva.sv
dv/sva/ctc_match_sva.sv
dv/unit/match/tb_match.sv

+incdir+rtl
rtl/ctc_secded_enc.v
rtl/ctc_secded_dec.v
rtl/ctc_ram_sp.v
rtl/ctc_l1buf.v
dv/models/fakeram7_256x256.v
dv/sva/ctc_ram_sp_sva.sv
dv/sva/ctc_l1buf_sva.sv
dv/unit/common/tb_read_reset_cover.sv
dv/unit/l1buf/tb_l1buf.sv

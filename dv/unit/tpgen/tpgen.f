+incdir+rtl
rtl/ctc_cfg_tmr_copy.v
rtl/ctc_tpgen_board.v
rtl/ctc_tpgen.v
dv/sva/ctc_tpgen_sva.sv
dv/unit/tpgen/tb_tpgen.sv

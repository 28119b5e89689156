+incdir+rtl
rtl/ctc_coinc_scan.v
rtl/ctc_coinc_count.v
rtl/ctc_coinc_segment.v
rtl/ctc_coinc_pick.v
rtl/ctc_coinc.v
dv/sva/ctc_coinc_sva.sv
dv/unit/coinc/tb_coinc.sv

+incdir+rtl
rtl/ctc_edge_ch.v
rtl/ctc_edge.v
rtl/ctc_deskew_calc.v
rtl/ctc_deskew_queue.v
rtl/ctc_deskew_compact.v
rtl/ctc_deskew_drop.v
rtl/ctc_deskew.v
dv/unit/deskew/tb_deskew.sv

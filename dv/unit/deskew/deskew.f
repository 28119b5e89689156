+incdir+rtl
rtl/ctc_edge_ch.v
rtl/ctc_edge.v
rtl/ctc_deskew_calc.v
rtl/ctc_deskew_queue.v
rtl/ctc_deskew_compact.v
rtl/ctc_deskew_drop.v
rtl/ctc_deskew.v
dv/sva/ctc_edge_sva.sv
dv/sva/ctc_deskew_sva.sv
dv/unit/deskew/tb_deskew.sv

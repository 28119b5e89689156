+incdir+rtl
rtl/ctc_edge_ch.v
rtl/ctc_edge.v
dv/sva/ctc_edge_sva.sv
dv/unit/edge/tb_edge.sv

+incdir+rtl
+incdir+dv/tb
dv/model/ctc_model_pkg.sv
dv/tb/ctc_tb_if.sv
dv/tb/ctc_tb_pkg.sv
dv/gls/ctc_gls_pkg.sv
dv/gls/tb_gls_ctc.sv

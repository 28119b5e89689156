-f rtl/ctc.f
-f dv/sva/checkers.f
+incdir+dv/tb
dv/model/ctc_model_pkg.sv
dv/tb/ctc_tb_if.sv
dv/tb/ctc_tb_pkg.sv
dv/tb/tb_ctc.sv

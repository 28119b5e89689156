dv/model/ctc_model_pkg.sv
dv/tb/tb_model.sv

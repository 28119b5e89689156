rtl/ctc_ram_sp.v
dv/models/fakeram7_256x256.v
dv/sva/ctc_ram_sp_sva.sv
dv/unit/wrappers/tb_ram_sp.sv

rtl/ctc_ram_1r1w.v
dv/models/fakeregfile_128x64.v
dv/sva/ctc_ram_1r1w_sva.sv
dv/unit/wrappers/tb_ram_1r1w.sv

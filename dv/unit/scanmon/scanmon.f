+incdir+rtl
rtl/ctc_ram_sp.v
rtl/ctc_scanmon_engine.v
rtl/ctc_scanmon.v
dv/sva/ctc_scanmon_sva.sv
dv/unit/scanmon/tb_scanmon.sv

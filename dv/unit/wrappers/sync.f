rtl/ctc_sync.v
dv/unit/wrappers/tb_sync.sv

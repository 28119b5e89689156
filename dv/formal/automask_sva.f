+incdir+rtl
rtl/ctc_sync.v
rtl/ctc_cfg_view.v
rtl/ctc_cfg_legal.v
rtl/ctc_cfg_regs.v
rtl/ctc_cfg_commit.v
rtl/ctc_cfg_tmr_copy.v
rtl/ctc_cfg_vote.v
rtl/ctc_cfg_scrub.v
rtl/ctc_cfg_automask.v
rtl/ctc_cfg_read.v
rtl/ctc_cfg_i2c.v
rtl/ctc_cfg.v
dv/sva/ctc_cfg_sva.sv
dv/sva/ctc_cfg_move_sva.sv
dv/sva/ctc_cfg_automask_sva.sv
dv/unit/cfg/tb_cfg.sv

# =============================================================================
# cfg_move.sby : drift moves on the active offsets at four boards
# =============================================================================
# Every input of the configuration unit is free, the move vectors and their
# ready flag included. The shadow parity check and the I2C target's writes
# are cut to free values. Any commit outcome and any write sequence of the
# target is then possible, which includes all those of the design.

[tasks]
move

[options]
mode prove
depth 5
timeout 480

[engines]
smtbmc bitwuzla

[script]
read_slang -I. ctc_defs.vh ctc_sync.v ctc_cfg_view.v ctc_cfg_legal.v ctc_cfg_regs.v ctc_cfg_commit.v ctc_cfg_tmr_copy.v ctc_cfg_vote.v ctc_cfg_scrub.v ctc_cfg_automask.v ctc_cfg_read.v ctc_cfg_i2c.v ctc_cfg.v ctc_fv_cfg_move.sv --top ctc_fv_cfg_move
hierarchy -top ctc_fv_cfg_move
proc
# The copies are kept for layout only, so the fields outside the offsets
# can be removed here
setattr -unset keep
cutpoint ctc_fv_cfg_move/w:u_cfg.parity_err
cutpoint ctc_fv_cfg_move/w:u_cfg.i2c_wr_valid ctc_fv_cfg_move/w:u_cfg.i2c_wr_addr ctc_fv_cfg_move/w:u_cfg.i2c_wr_data
prep -top ctc_fv_cfg_move

[files]
../../rtl/ctc_defs.vh
../../rtl/ctc_cfg_map.vh
../../rtl/ctc_cfg_fields.vh
../../rtl/ctc_sync.v
../../rtl/ctc_cfg_view.v
../../rtl/ctc_cfg_legal.v
../../rtl/ctc_cfg_regs.v
../../rtl/ctc_cfg_commit.v
../../rtl/ctc_cfg_tmr_copy.v
../../rtl/ctc_cfg_vote.v
../../rtl/ctc_cfg_scrub.v
../../rtl/ctc_cfg_automask.v
../../rtl/ctc_cfg_read.v
../../rtl/ctc_cfg_i2c.v
../../rtl/ctc_cfg.v
ctc_fv_cfg_move.sv

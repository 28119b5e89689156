# =============================================================================
# noise.sby : automatic mask proofs at four boards
# =============================================================================
# The time base is the timing unit's phase counter with a free strobe and a
# free BCR, so crossings may be cut short and a boundary may come at any
# crossing. Samples, busy state, commands, reads, clear writes and reset are
# free in every cycle, and a commit may change every noise setting at every
# boundary within its clamped range. The counters keep their full width.
#
# hold runs the mask unit alone with a free decision and upsets of the
# copies. The limit and noisy tasks run it with the monitor. The limit tasks
# cut the channels' noisy flags to free values, as the bound holds for any
# candidates, which keeps the counts out of those proofs.

[tasks]
hold
limit_take
limit_load
noisy

[options]
mode prove
hold: depth 2
limit_take: depth 1
limit_load: depth 1
noisy: depth 1
timeout 1800

[engines]
smtbmc bitwuzla

[script]
hold: read_slang -DFV_HOLD -I. ctc_defs.vh ctc_cfg_tmr_copy.v ctc_cfg_vote.v ctc_cfg_automask.v ctc_fv_noise.sv --top ctc_fv_noise
limit_take: read_slang -DFV_LIMIT -DFV_LIMIT_TAKE -I. ctc_defs.vh ctc_cfg_tmr_copy.v ctc_cfg_vote.v ctc_cfg_automask.v ctc_noise_count.v ctc_noise_decide.v ctc_noise.v ctc_fv_noise.sv --top ctc_fv_noise
limit_load: read_slang -DFV_LIMIT -DFV_LIMIT_LOAD -I. ctc_defs.vh ctc_cfg_tmr_copy.v ctc_cfg_vote.v ctc_cfg_automask.v ctc_noise_count.v ctc_noise_decide.v ctc_noise.v ctc_fv_noise.sv --top ctc_fv_noise
noisy: read_slang -DFV_NOISY -I. ctc_defs.vh ctc_cfg_tmr_copy.v ctc_cfg_vote.v ctc_cfg_automask.v ctc_noise_count.v ctc_noise_decide.v ctc_noise.v ctc_fv_noise.sv --top ctc_fv_noise
prep -top ctc_fv_noise
limit_take: cutpoint ctc_fv_noise/w:u_noise.over
limit_load: cutpoint ctc_fv_noise/w:u_noise.over
limit_take: prep -top ctc_fv_noise
limit_load: prep -top ctc_fv_noise
# An upset is given to a copy by cutting its register
hold: cutpoint ctc_fv_noise/w:u_am.u_am_copy_a.copy_reg ctc_fv_noise/w:u_am.u_am_copy_b.copy_reg ctc_fv_noise/w:u_am.u_am_copy_c.copy_reg
hold: prep -top ctc_fv_noise

[files]
../../rtl/ctc_defs.vh
../../rtl/ctc_cfg_tmr_copy.v
../../rtl/ctc_cfg_vote.v
../../rtl/ctc_cfg_automask.v
../../rtl/ctc_noise_count.v
../../rtl/ctc_noise_decide.v
../../rtl/ctc_noise.v
ctc_fv_noise.sv

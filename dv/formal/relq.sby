# =============================================================================
# relq.sby : command release queue proof
# =============================================================================
[tasks]
release

[options]
mode prove
depth 1
timeout 170

[engines]
smtbmc --nomem bitwuzla

[script]
read_slang -I. ctc_defs.vh ctc_timing_relq.v ctc_fv_relq.sv --top ctc_fv_relq
prep -top ctc_fv_relq

[files]
../../rtl/ctc_defs.vh
../../rtl/ctc_timing_relq.v
ctc_fv_relq.sv

# =============================================================================
# relq.sby : command release queue proof
# =============================================================================
[tasks]
release

[options]
mode prove
depth 1
timeout 480

[engines]
smtbmc --nomem bitwuzla

[script]
# One queue, the one with the payload. The five queues of the unit are copies
# of one generate body that share only the step and the crossing, and every
# other copy is this one without its payload.
read_slang -I. ctc_defs.vh ctc_timing_relq.v ctc_fv_relq.sv --top ctc_fv_relq -G TYPES=1 -G PAYLOAD_TYPE=0
prep -top ctc_fv_relq

[files]
../../rtl/ctc_defs.vh
../../rtl/ctc_timing_relq.v
ctc_fv_relq.sv

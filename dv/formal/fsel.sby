# =============================================================================
# fsel.sby : frame choice, health, trust and active input proofs
# =============================================================================
# Every input of the unit is free in every cycle, the step and reset
# included. The harness assumes only a start in reset, one outcome per frame
# and a limit of 1 to 255.

[tasks]
used
progress
active
choice
model

[options]
mode prove
depth 1
timeout 480

# The active input and the whole state are proved by PDR. The harness keeps
# the ports of the previous step, and k-induction cannot tie that record to
# the unit's own registers across a run of cycles without a step, whose
# length the specification does not bound.
[engines]
used: smtbmc bitwuzla
progress: smtbmc bitwuzla
choice: smtbmc bitwuzla
active: abc pdr
model: abc pdr

[script]
used: read_slang -DFV_USED -I. ctc_defs.vh ctc_timing_fsel.v ctc_fv_fsel.sv --top ctc_fv_fsel
progress: read_slang -DFV_PROGRESS -I. ctc_defs.vh ctc_timing_fsel.v ctc_fv_fsel.sv --top ctc_fv_fsel
active: read_slang -DFV_ACTIVE -I. ctc_defs.vh ctc_timing_fsel.v ctc_fv_fsel.sv --top ctc_fv_fsel
choice: read_slang -DFV_CHOICE -I. ctc_defs.vh ctc_timing_fsel.v ctc_fv_fsel.sv --top ctc_fv_fsel
model: read_slang -DFV_MODEL -I. ctc_defs.vh ctc_timing_fsel.v ctc_fv_fsel.sv --top ctc_fv_fsel
prep -top ctc_fv_fsel

[files]
../../rtl/ctc_defs.vh
../../rtl/ctc_timing_fsel.v
ctc_fv_fsel.sv

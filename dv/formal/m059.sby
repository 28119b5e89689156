# =============================================================================
# m059.sby : equivalence of mutant M059 with the region count sum
# =============================================================================
# Mutant M059 widens the zero extension of each group count in the
# derandomizer's region count sum. The sum is truncated to COUNT_W bits, so
# the proof compares the two sums for every group count at 4 and 16 boards.

[tasks]
boards4
boards16

[options]
mode prove
depth 1
timeout 480

[engines]
smtbmc bitwuzla

[script]
boards4: read_slang -I. -G N_BOARDS=4 ctc_defs.vh ctc_fv_m059.sv --top ctc_fv_m059
boards16: read_slang -I. -G N_BOARDS=16 ctc_defs.vh ctc_fv_m059.sv --top ctc_fv_m059
prep -top ctc_fv_m059

[files]
../../rtl/ctc_defs.vh
ctc_fv_m059.sv

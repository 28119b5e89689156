# =============================================================================
# pack.sby : packer proofs at four boards
# =============================================================================
[tasks]
events
progress

[options]
mode prove
events: depth 2
progress: depth 1
timeout 480

[engines]
smtbmc boolector

[script]
events: read_slang -DFV_EVENTS -I. ctc_defs.vh ctc_pack.v ctc_fv_pack.sv --top ctc_fv_pack
progress: read_slang -DFV_PROGRESS -I. ctc_defs.vh ctc_pack.v ctc_fv_pack.sv --top ctc_fv_pack
prep -top ctc_fv_pack

[files]
../../rtl/ctc_defs.vh
../../rtl/ctc_pack.v
ctc_fv_pack.sv

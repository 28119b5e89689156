// =============================================================================
// tb_match_bind.sv : matcher checker bound into tb_match
// =============================================================================
`include "ctc_defs.vh"

bind tb_match ctc_match_sva #(
    .N_BOARDS(N_BOARDS)
) u_ctc_match_sva (
    .i_phase(`CTC_PHASE_W'(phase)),
    `include "ctc_match_bind_ports.svh"
);

// =============================================================================
// ctc_match_bind.sv : matcher checker bound into ctc_top
// =============================================================================

bind ctc_top ctc_match_sva #(
    .N_BOARDS(N_BOARDS)
) u_ctc_match_sva (
    .i_phase(tb_phase),
    `include "ctc_match_bind_ports.svh"
);

// =============================================================================
// tb_match_bind.sv : matcher checker bound into tb_match
// =============================================================================
`include "ctc_defs.vh"

bind tb_match ctc_match_sva #(
    .N_BOARDS(N_BOARDS)
) u_ctc_match_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .i_phase        (`CTC_PHASE_W'(phase)),
    .s_l1a_valid    (u_match.s_l1a_valid),
    .s_l1a_trig     (u_match.s_l1a_trig),
    .s_l1a_first    (u_match.s_l1a_first),
    .s_l1a_len      (u_match.s_l1a_len),
    .s_str_valid    (u_match.s_str_valid),
    .s_str_first    (u_match.s_str_first),
    .s_str_len      (u_match.s_str_len),
    .s_str_bcid     (u_match.s_str_bcid),
    .s_r3_valid     (u_match.s_r3_valid),
    .s_r3_trig      (u_match.s_r3_trig),
    .i_admit        (u_match.i_admit),
    .m_rd_valid     (u_match.m_rd_valid),
    .m_rd_ready     (u_match.m_rd_ready),
    .m_rd_xing      (u_match.m_rd_xing),
    .s_rd_valid     (u_match.s_rd_valid),
    .resp_window    (u_match.resp_window),
    .m_rec_valid    (u_match.m_rec_valid),
    .m_rec_ready    (u_match.m_rec_ready),
    .m_rec          (u_match.m_rec),
    .m_rec_flags    (u_match.m_rec_flags),
    .m_rec_last     (u_match.m_rec_last),
    .m_rec_bcid     (u_match.m_rec_bcid),
    .m_rec_bcid_na  (u_match.m_rec_bcid_na),
    .m_tb_valid     (u_match.m_tb_valid),
    .queue_count_reg(u_match.queue_count_reg),
    .queue_pop      (u_match.queue_pop),
    .out_count_reg  (u_match.out_count_reg),
    .reserved_reg   (u_match.reserved_reg)
);

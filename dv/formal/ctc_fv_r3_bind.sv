// =============================================================================
// ctc_fv_r3_bind.sv : regional readout checker in the derandomizer testbench
// =============================================================================
bind tb_derand ctc_r3_sva u_ctc_r3_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .r3_valid    (r3_valid),
    .r3_num      (r3_num),
    .r3_mask     (r3_mask),
    .r3_floss    (r3_floss),
    .pkt_valid   (pkt_valid),
    .pkt_ready   (pkt_ready),
    .pkt_num     (pkt_num),
    .pkt_mask    (pkt_mask),
    .pkt_bcid    (pkt_bcid),
    .pkt_flags   (pkt_flags),
    .pkt_buf     (pkt_buf),
    .desc_valid  (desc_valid),
    .desc_ready  (desc_ready),
    .desc_count  (desc_count),
    .pfree_valid (pfree_valid),
    .pfree_buf   (pfree_buf),
    .m_data      (data),
    .m_data_valid(data_valid),
    .m_data_last (data_last),
    .m_data_ready(data_ready),
    .clear       (clear),
    .reg_rd      (reg_rd),
    .reg_addr    (reg_addr),
    .reg_ack     (reg_ack),
    .reg_rdata   (reg_rdata)
);

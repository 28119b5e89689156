// =============================================================================
// ctc_fv_r3_faults.sv : planted faults around the derandomizer and packer
// =============================================================================
// These are deliberate test bugs. Each wraps an unchanged unit and spoils one
// port behaviour, so that the regional readout proofs and the checker can be
// seen to fail. They are never part of the product.
`include "ctc_defs.vh"

module ctc_fv_r3_derand_fault #(
    parameter N_BOARDS    = 16,
    parameter BUFFER_ROWS = 16,
    parameter FAULT       = 1
) (
    input  wire                               clk,
    input  wire                               rst_n,
    input  wire [           `CTC_PHASE_W-1:0] i_phase,
    input  wire                               s_l1a_valid,
    input  wire [            `CTC_L1ID_W-1:0] s_l1a_l1id,
    input  wire                               s_str_valid,
    input  wire [       `CTC_FRAME_NUM_W-1:0] s_str_num,
    input  wire                               s_r3_valid,
    input  wire [          `CTC_R3_NUM_W-1:0] s_r3_num,
    input  wire [         `CTC_R3_MASK_W-1:0] s_r3_mask,
    input  wire                               s_r3_floss,
    input  wire                               s_rec_valid,
    output wire                               s_rec_ready,
    input  wire [`CTC_REC_W(16*N_BOARDS)-1:0] s_rec,
    input  wire [        `CTC_REC_FLAG_W-1:0] s_rec_flags,
    input  wire                               s_rec_last,
    input  wire [            `CTC_BCID_W-1:0] s_rec_bcid,
    input  wire                               s_rec_bcid_na,
    input  wire [        `CTC_BUSY_THR_W-1:0] i_busy_threshold,
    input  wire [    `CTC_STREAM_SLOTS_W-1:0] i_stream_slots,
    input  wire [      `CTC_R3_BUFFERS_W-1:0] i_r3_buffers,
    output wire                               m_desc_valid,
    input  wire                               m_desc_ready,
    output wire [            `CTC_L1ID_W-1:0] m_desc_l1id,
    output wire [            `CTC_BCID_W-1:0] m_desc_bcid,
    output wire [             `CTC_EVF_W-1:0] m_desc_flags,
    output wire [                        2:0] m_desc_len,
    output wire [         `CTC_SLOT_ID_W-1:0] m_desc_slot,
    output wire [           `CTC_WIN_MAX-1:0] m_desc_keep,
    output wire [           `CTC_WIN_MAX-1:0] m_desc_xing_only,
    output wire [         `CTC_RUN_CNT_W-1:0] m_desc_count,
    output wire                               m_desc_frame,
    output wire                               m_pkt_valid,
    input  wire                               m_pkt_ready,
    output wire [          `CTC_R3_NUM_W-1:0] m_pkt_num,
    output wire [         `CTC_R3_MASK_W-1:0] m_pkt_mask,
    output wire [            `CTC_BCID_W-1:0] m_pkt_bcid,
    output wire [             `CTC_PKF_W-1:0] m_pkt_flags,
    output wire [           `CTC_COUNT_W-1:0] m_pkt_count,
    output wire [          `CTC_R3_BUF_W-1:0] m_pkt_buf,
    input  wire                               s_drd_valid,
    input  wire                               s_drd_buf,
    input  wire [         `CTC_SLOT_ID_W-1:0] s_drd_slot,
    input  wire [                        2:0] s_drd_pos,
    output wire                               m_drd_valid,
    output wire [`CTC_REC_W(16*N_BOARDS)-1:0] m_drd_rec,
    output wire [        `CTC_REC_FLAG_W-1:0] m_drd_flags,
    input  wire                               s_free_valid,
    input  wire [         `CTC_SLOT_ID_W-1:0] s_free_slot,
    input  wire                               s_start_valid,
    input  wire                               s_pfree_valid,
    input  wire [          `CTC_R3_BUF_W-1:0] s_pfree_buf,
    output wire                               o_busy,
    input  wire                               i_clear,
    input  wire                               i_reg_rd,
    input  wire [            `CTC_REG_AW-1:0] i_reg_addr,
    output wire                               o_reg_ack,
    output wire [            `CTC_REG_DW-1:0] o_reg_rdata
);

  wire                     core_pkt_valid;
  wire                     core_pkt_ready;
  wire [   `CTC_PKF_W-1:0] core_pkt_flags;
  wire [`CTC_R3_BUF_W-1:0] core_pkt_buf;
  wire [  `CTC_REG_DW-1:0] core_reg_rdata;

  // Fault 1: the LOST flag never reaches a packet
  // Fault 2: the lost count reads back as 0
  // Fault 3: descriptors of odd request numbers are dropped
  // Fault 4: every packet is given buffer 0
  wire swallow = FAULT == 3 && m_pkt_num[0];

  assign m_pkt_valid = core_pkt_valid && !swallow;
  assign core_pkt_ready = m_pkt_ready || swallow;
  assign m_pkt_flags = (FAULT == 1) ? (core_pkt_flags & ~(7'd1 << `CTC_PKF_LOST)) : core_pkt_flags;
  assign m_pkt_buf = (FAULT == 4) ? {`CTC_R3_BUF_W{1'b0}} : core_pkt_buf;
  assign o_reg_rdata = (FAULT == 2) ? {`CTC_REG_DW{1'b0}} : core_reg_rdata;

  ctc_derand #(
      .N_BOARDS   (N_BOARDS),
      .BUFFER_ROWS(BUFFER_ROWS)
  ) u_core (
      .*,
      .m_pkt_valid(core_pkt_valid),
      .m_pkt_ready(core_pkt_ready),
      .m_pkt_flags(core_pkt_flags),
      .m_pkt_buf  (core_pkt_buf),
      .o_reg_rdata(core_reg_rdata)
  );

endmodule

module ctc_fv_r3_pack_fault #(
    parameter N_BOARDS = 16,
    parameter FAULT    = 5
) (
    input  wire                               clk,
    input  wire                               rst_n,
    input  wire                               s_desc_valid,
    output wire                               s_desc_ready,
    input  wire [            `CTC_L1ID_W-1:0] s_desc_l1id,
    input  wire [            `CTC_BCID_W-1:0] s_desc_bcid,
    input  wire [             `CTC_EVF_W-1:0] s_desc_flags,
    input  wire [                        2:0] s_desc_len,
    input  wire [         `CTC_SLOT_ID_W-1:0] s_desc_slot,
    input  wire [           `CTC_WIN_MAX-1:0] s_desc_keep,
    input  wire [           `CTC_WIN_MAX-1:0] s_desc_xing_only,
    input  wire [         `CTC_RUN_CNT_W-1:0] s_desc_count,
    input  wire                               s_desc_frame,
    input  wire                               s_pkt_valid,
    output wire                               s_pkt_ready,
    input  wire [          `CTC_R3_NUM_W-1:0] s_pkt_num,
    input  wire [         `CTC_R3_MASK_W-1:0] s_pkt_mask,
    input  wire [            `CTC_BCID_W-1:0] s_pkt_bcid,
    input  wire [             `CTC_PKF_W-1:0] s_pkt_flags,
    input  wire [           `CTC_COUNT_W-1:0] s_pkt_count,
    input  wire [          `CTC_R3_BUF_W-1:0] s_pkt_buf,
    output wire                               m_drd_valid,
    output wire [         `CTC_SLOT_ID_W-1:0] m_drd_slot,
    output wire [                        2:0] m_drd_pos,
    output wire                               m_drd_buf,
    input  wire                               s_drd_valid,
    input  wire [`CTC_REC_W(16*N_BOARDS)-1:0] s_drd_rec,
    input  wire [        `CTC_REC_FLAG_W-1:0] s_drd_flags,
    output wire                               m_free_valid,
    output wire [         `CTC_SLOT_ID_W-1:0] m_free_slot,
    output wire                               m_pfree_valid,
    output wire [          `CTC_R3_BUF_W-1:0] m_pfree_buf,
    output wire                               m_start_valid,
    output wire [            `CTC_WORD_W-1:0] m_data,
    output wire                               m_data_valid,
    output wire                               m_data_last,
    input  wire                               m_data_ready
);

  wire                     core_desc_valid;
  wire                     core_desc_ready;
  wire                     core_pkt_valid;
  wire                     core_pkt_ready;
  wire [`CTC_R3_BUF_W-1:0] core_pfree_buf;

  // Fault 5: a packet waits while an event or frame descriptor is offered
  // Fault 6: strict packet priority, no event or frame while a packet waits
  // Fault 7: header 0 loses bit 0 of the region mask
  // Fault 8: the buffer after the packet's own is released
  assign core_pkt_valid = s_pkt_valid && !(FAULT == 5 && s_desc_valid);
  assign s_pkt_ready = core_pkt_ready && core_pkt_valid;
  assign core_desc_valid = s_desc_valid && !(FAULT == 6 && s_pkt_valid);
  assign s_desc_ready = core_desc_ready && core_desc_valid;
  assign m_pfree_buf = (FAULT == 8) ? core_pfree_buf + 1'b1 : core_pfree_buf;

  ctc_pack #(
      .N_BOARDS(N_BOARDS)
  ) u_core (
      .*,
      .s_desc_valid(core_desc_valid),
      .s_desc_ready(core_desc_ready),
      .s_pkt_valid (core_pkt_valid),
      .s_pkt_ready (core_pkt_ready),
      .s_pkt_mask  ((FAULT == 7) ? (s_pkt_mask & 4'b1110) : s_pkt_mask),
      .m_pfree_buf (core_pfree_buf)
  );

endmodule

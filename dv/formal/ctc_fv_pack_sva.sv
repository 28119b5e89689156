// =============================================================================
// ctc_fv_pack_sva.sv : proof properties of ctc_pack for simulation
// =============================================================================
`include "ctc_defs.vh"

module ctc_fv_pack_sva (
    input wire                      clk,
    input wire                      rst_n,
    input wire                      s_desc_valid,
    input wire                      s_desc_ready,
    input wire [   `CTC_L1ID_W-1:0] s_desc_l1id,
    input wire [    `CTC_EVF_W-1:0] s_desc_flags,
    input wire [`CTC_SLOT_ID_W-1:0] s_desc_slot,
    input wire [`CTC_RUN_CNT_W-1:0] s_desc_count,
    input wire                      s_desc_frame,
    input wire                      m_free_valid,
    input wire [`CTC_SLOT_ID_W-1:0] m_free_slot,
    input wire [   `CTC_WORD_W-1:0] m_data,
    input wire                      m_data_valid,
    input wire                      m_data_last,
    input wire                      m_data_ready,
    input wire [               2:0] state_reg,
    input wire                      advance,
    input wire                      s_drd_valid,
    input wire                      rec_here_reg
);

  localparam EVENT_WORDS = 178;
  localparam [2:0] S_HDR0 = 3'd0;
  localparam [2:0] S_XING = 3'd2;
  localparam [2:0] S_TRAILER = 3'd5;

  typedef struct packed {
    logic [`CTC_L1ID_W-1:0]    l1id;
    logic [`CTC_RUN_CNT_W-1:0] count;
    logic                      busy;
    logic [`CTC_SLOT_ID_W-1:0] slot;
    logic                      frame;
    logic                      l1id_na;
  } desc_t;

  // ---------------------------------------------------------------------------
  // Readout stream observer
  // ---------------------------------------------------------------------------
  desc_t                      taken                              [$];
  desc_t                      out_desc;
  bit                         in_event;
  logic  [   `CTC_L1ID_W-1:0] event_l1id;
  logic  [`CTC_RUN_CNT_W-1:0] left;
  bit                         free_due;
  bit                         header_ok;
  bit                         trailer_ok;

  wire                        pop = m_data_valid && m_data_ready;
  wire                        first_word = pop && !in_event;
  wire                        new_desc = first_word && left == 0;

  always @(*) begin
    header_ok = 1'b0;
    if (new_desc) begin
      header_ok = taken.size() != 0 && m_data[27] == taken[0].l1id_na &&
          m_data[23:0] == (taken[0].l1id_na ? '0 : taken[0].l1id) &&
          m_data[31:28] == (taken[0].frame ? `CTC_WT_FRAME_HDR0 : `CTC_WT_HDR0);
    end else begin
      header_ok = m_data[27] == out_desc.l1id_na &&
          m_data[23:0] == (out_desc.l1id_na ? '0 : event_l1id + 1'b1) &&
          m_data[31:28] == `CTC_WT_HDR0;
    end
    header_ok  = header_ok && m_data[26:24] == 3'd0 && !m_data_last;
    trailer_ok = m_data[31:28] == `CTC_WT_TRAILER &&
        m_data[27:16] == (out_desc.l1id_na ? 12'd0 : event_l1id[11:0]);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      taken.delete();
      in_event <= 1'b0;
      left     <= '0;
      free_due <= 1'b0;
    end else begin
      if (first_word) begin
        in_event <= 1'b1;
        if (new_desc && taken.size() != 0) begin
          out_desc   <= taken[0];
          event_l1id <= taken[0].l1id;
          left       <= taken[0].count - 1'b1;
          void'(taken.pop_front());
        end else begin
          event_l1id <= event_l1id + 1'b1;
          left       <= left - 1'b1;
        end
      end else if (pop && m_data_last) begin
        in_event <= 1'b0;
      end
      free_due <= pop && in_event && m_data_last && !out_desc.busy;
      // Bit 6 of a frame's flags is LOST, never BUSY
      if (s_desc_valid && s_desc_ready)
        taken.push_back('{s_desc_l1id, s_desc_count, s_desc_flags[`CTC_EVF_BUSY] && !s_desc_frame,
                        s_desc_slot, s_desc_frame, s_desc_flags[`CTC_EVF_L1ID_NA]});
    end
  end

  // ---------------------------------------------------------------------------
  // Run expansion, order and one trailer per event
  // ---------------------------------------------------------------------------
  a_fv_pack_header :
  assert property (@(posedge clk) disable iff (!rst_n) first_word |-> header_ok)
  else $error("ctc_pack: header 0 %h out of order", m_data);

  a_fv_pack_trailer :
  assert property (@(posedge clk) disable iff (!rst_n) (pop && in_event && m_data_last) |-> trailer_ok)
  else $error("ctc_pack: trailer %h does not close event %h", m_data, event_l1id);

  a_fv_pack_one_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) (s_desc_valid && s_desc_ready) |-> taken.size() == 0)
  else $error("ctc_pack: descriptor taken before the previous one started");

  // ---------------------------------------------------------------------------
  // Slots freed once, after the trailer of their event
  // ---------------------------------------------------------------------------
  a_fv_pack_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_free_valid == free_due && (!free_due || m_free_slot == out_desc.slot))
  else $error("ctc_pack: slot %0d freed out of turn", m_free_slot);

  // ---------------------------------------------------------------------------
  // Bounded progress
  // ---------------------------------------------------------------------------
  // Cycles since header 0 of the current event entered the output queue,
  // counted only while m_data_ready has stayed high since then
  bit          timing;
  int unsigned event_cycles;

  wire         event_start = advance && state_reg == S_HDR0;
  wire         event_end = advance && state_reg == S_TRAILER;
  wire         read_waiting = state_reg == S_XING && !rec_here_reg && !s_drd_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      timing <= 1'b0;
    end else if (event_start) begin
      timing       <= m_data_ready;
      event_cycles <= 1;
    end else if (event_end) begin
      timing <= 1'b0;
    end else begin
      timing <= timing && m_data_ready;
      event_cycles <= event_cycles + 1;
    end
  end

  a_fv_pack_no_read_wait :
  assert property (@(posedge clk) disable iff (!rst_n) !read_waiting)
  else $error("ctc_pack: crossing word waits for its slot read");

  a_fv_pack_progress :
  assert property (@(posedge clk) disable iff (!rst_n) timing |-> event_cycles < EVENT_WORDS)
  else $error("ctc_pack: event open for %0d cycles with the stream ready", event_cycles);

  a_fv_pack_trailer_out :
  assert property (@(posedge clk) disable iff (!rst_n)
      (event_end && timing && m_data_ready) |=> (m_data_valid && m_data_last))
  else $error("ctc_pack: trailer held in the output queue with the stream ready");

endmodule

bind ctc_pack ctc_fv_pack_sva u_ctc_fv_pack_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .s_desc_valid(s_desc_valid),
    .s_desc_ready(s_desc_ready),
    .s_desc_l1id (s_desc_l1id),
    .s_desc_flags(s_desc_flags),
    .s_desc_slot (s_desc_slot),
    .s_desc_count(s_desc_count),
    .s_desc_frame(s_desc_frame),
    .m_free_valid(m_free_valid),
    .m_free_slot (m_free_slot),
    .m_data      (m_data),
    .m_data_valid(m_data_valid),
    .m_data_last (m_data_last),
    .m_data_ready(m_data_ready),
    .state_reg   (state_reg),
    .advance     (advance),
    .s_drd_valid (s_drd_valid),
    .rec_here_reg(rec_here_reg)
);

// =============================================================================
// ctc_r3_sva.sv : regional readout outcome, order and priority checker
// =============================================================================
`include "ctc_defs.vh"

module ctc_r3_sva (
    input wire                      clk,
    input wire                      rst_n,
    input wire                      r3_valid,
    input wire [ `CTC_R3_NUM_W-1:0] r3_num,
    input wire [`CTC_R3_MASK_W-1:0] r3_mask,
    input wire                      r3_floss,
    input wire                      pkt_valid,
    input wire                      pkt_ready,
    input wire [ `CTC_R3_NUM_W-1:0] pkt_num,
    input wire [`CTC_R3_MASK_W-1:0] pkt_mask,
    input wire [   `CTC_BCID_W-1:0] pkt_bcid,
    input wire [    `CTC_PKF_W-1:0] pkt_flags,
    input wire [ `CTC_R3_BUF_W-1:0] pkt_buf,
    input wire                      desc_valid,
    input wire                      desc_ready,
    input wire [`CTC_RUN_CNT_W-1:0] desc_count,
    input wire                      pfree_valid,
    input wire [ `CTC_R3_BUF_W-1:0] pfree_buf,
    input wire [   `CTC_WORD_W-1:0] m_data,
    input wire                      m_data_valid,
    input wire                      m_data_last,
    input wire                      m_data_ready,
    input wire                      clear,
    input wire                      reg_rd,
    input wire [   `CTC_REG_AW-1:0] reg_addr,
    input wire                      reg_ack,
    input wire [   `CTC_REG_DW-1:0] reg_rdata
);

  localparam BUFFERS = `CTC_R3_BUFFERS;

  // An R3 is decided 6 cycles after it arrives, so one older than this has
  // its outcome in the lost count
  localparam DECIDED_AGE = 16;

  typedef struct packed {
    logic [`CTC_R3_NUM_W-1:0]  num;
    logic [`CTC_R3_MASK_W-1:0] mask;
    logic                      floss;
    logic                      counted;
    longint                    arrival;
  } request_t;

  longint cycle;

  always @(posedge clk) cycle <= cycle + 1;

  initial cycle = 0;

  // ---------------------------------------------------------------------------
  // Requests without an outcome seen yet
  // ---------------------------------------------------------------------------
  // A descriptor names a waiting R3. Every R3 ahead of it sent none and is
  // taken as lost, and it must carry their lost and FRAME_LOSS flags.
  request_t waiting[$];
  int       found;
  bit       expect_lost;
  bit       expect_floss;
  int       lost_counted;
  int       lost_uncounted;
  longint   clear_cycle;

  wire      pkt_take = pkt_valid && pkt_ready;

  always @(*) begin
    found = -1;
    expect_lost = 1'b0;
    expect_floss = 1'b0;
    foreach (waiting[i]) begin
      if (found < 0 && waiting[i].num == pkt_num) begin
        found = i;
        expect_floss = expect_floss || waiting[i].floss;
      end else if (found < 0) begin
        expect_lost = 1'b1;
        expect_floss = expect_floss || waiting[i].floss;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      waiting.delete();
      lost_counted   <= 0;
      lost_uncounted <= 0;
      clear_cycle    <= cycle;
    end else begin
      if (pkt_take && found >= 0) begin
        int counted;
        int uncounted;
        counted   = 0;
        uncounted = 0;
        for (int i = 0; i < found; i++) begin
          if (waiting[0].counted) counted++;
          else uncounted++;
          void'(waiting.pop_front());
        end
        void'(waiting.pop_front());
        lost_counted   <= lost_counted + counted;
        lost_uncounted <= lost_uncounted + uncounted;
      end
      if (clear) begin
        lost_counted   <= 0;
        lost_uncounted <= 0;
        clear_cycle    <= cycle;
        foreach (waiting[i]) waiting[i].counted = 1'b0;
      end
      if (r3_valid) waiting.push_back('{r3_num, r3_mask, r3_floss, !clear && cycle > clear_cycle + 2, cycle});
    end
  end

  a_descriptor_of_waiting_r3 :
  assert property (@(posedge clk) disable iff (!rst_n) pkt_take |-> found >= 0)
  else $error("ctc_r3: descriptor of R3 %0h, which is not waiting or was passed over", $sampled(pkt_num));

  a_descriptor_mask :
  assert property (@(posedge clk) disable iff (!rst_n) pkt_take && found >= 0 |-> pkt_mask == waiting[found].mask)
  else $error("ctc_r3: R3 %0h has mask %h", $sampled(pkt_num), $sampled(pkt_mask));

  a_descriptor_flags :
  assert property (@(posedge clk) disable iff (!rst_n) pkt_take && found >= 0 |->
      pkt_flags[`CTC_PKF_LOST] == expect_lost && pkt_flags[`CTC_PKF_FLOSS] == expect_floss)
  else $error("ctc_r3: R3 %0h has LOST %0d FRAME_LOSS %0d, expected %0d %0d", $sampled(pkt_num),
              $sampled(pkt_flags[`CTC_PKF_LOST]), $sampled(pkt_flags[`CTC_PKF_FLOSS]), $sampled(expect_lost),
              $sampled(expect_floss));

  a_descriptor_held :
  assert property (@(posedge clk) disable iff (!rst_n) pkt_valid && !pkt_ready |=>
      pkt_valid && $stable(pkt_num) && $stable(pkt_mask) && $stable(pkt_flags) && $stable(pkt_buf) &&
      $stable(pkt_bcid))
  else $error("ctc_r3: packet descriptor changed before it was taken");

  // ---------------------------------------------------------------------------
  // Lost count read back
  // ---------------------------------------------------------------------------
  // An R3 passed over by a descriptor is lost. Of the R3s still waiting, at
  // most one per buffer can still hold one, so every older one beyond that
  // is lost as well. A read in the cycles after a clear is not judged.
  logic [`CTC_REG_AW-1:0] read_addr;
  int                     waiting_old;
  int                     lost_low;
  int                     lost_high;

  always @(posedge clk) if (reg_rd) read_addr <= reg_addr;

  always @(*) begin
    waiting_old = 0;
    foreach (waiting[i]) if (waiting[i].counted && waiting[i].arrival + DECIDED_AGE <= cycle) waiting_old++;
    lost_low  = lost_counted + ((waiting_old > BUFFERS) ? waiting_old - BUFFERS : 0);
    lost_high = lost_counted + lost_uncounted + waiting.size();
  end

  wire count_read = reg_ack && read_addr == `CTC_A_R3_LOST_CNT && cycle > clear_cycle + 3;

  a_lost_count :
  assert property (@(posedge clk) disable iff (!rst_n) count_read && reg_rdata != 16'hFFFF |->
      reg_rdata >= lost_low && reg_rdata <= lost_high)
  else $error("ctc_r3: R3_LOST_CNT reads %0d, expected %0d to %0d", $sampled(reg_rdata), $sampled(lost_low),
              $sampled(lost_high));

  // ---------------------------------------------------------------------------
  // Packer choice at each boundary
  // ---------------------------------------------------------------------------
  // A choice is owed from reset and from the first cycle in which a trailer
  // is offered. A waiting packet goes first unless a packet was just sent and
  // an event or frame waits. The next event of a run held since its
  // descriptor's take waits from the cycle after the boundary before it.
  bit                      due;
  bit                      last_pkt;
  bit                      run_wait;
  logic [`CTC_RUN_CNT_W-1:0] run_left;
  bit                      trailer_waiting;
  int                      ev_passed;
  int                      pkt_passed;

  wire                     desc_take = desc_valid && desc_ready;
  wire                     boundary = m_data_valid && m_data_last && !trailer_waiting;
  wire                     choice_due = due || boundary;
  wire                     in_run = run_left != '0;
  wire                     ev_wait = in_run ? run_wait : desc_valid;
  wire                     choose_pkt = choice_due && pkt_valid && !(last_pkt && ev_wait);
  wire                     choose_ev = choice_due && ev_wait && !choose_pkt;

  always @(posedge clk) begin
    if (!rst_n) begin
      due             <= 1'b1;
      last_pkt        <= 1'b0;
      run_wait        <= 1'b0;
      run_left        <= '0;
      trailer_waiting <= 1'b0;
      ev_passed       <= 0;
      pkt_passed      <= 0;
    end else begin
      trailer_waiting <= m_data_valid && m_data_last && !m_data_ready;
      if (choose_pkt || choose_ev) begin
        due      <= 1'b0;
        last_pkt <= choose_pkt;
      end else if (boundary) begin
        due <= 1'b1;
      end
      if (desc_take) run_left <= desc_count - 1'b1;
      else if (choose_ev && in_run) run_left <= run_left - 1'b1;
      if (choose_ev) run_wait <= 1'b0;
      else if (boundary && in_run) run_wait <= 1'b1;
      if (choose_ev) ev_passed <= 0;
      else if (pkt_take && ev_wait) ev_passed <= ev_passed + 1;
      if (choose_pkt) pkt_passed <= 0;
      else if (choose_ev && pkt_valid) pkt_passed <= pkt_passed + 1;
    end
  end

  a_packet_choice :
  assert property (@(posedge clk) disable iff (!rst_n) pkt_take == choose_pkt)
  else $error("ctc_r3: packet take %0d, expected %0d (due %0d, packet just sent %0d, event waiting %0d)",
              $sampled(pkt_take), $sampled(choose_pkt), $sampled(choice_due), $sampled(last_pkt),
              $sampled(ev_wait));

  a_event_choice :
  assert property (@(posedge clk) disable iff (!rst_n) desc_take == (choose_ev && !in_run))
  else $error("ctc_r3: event take %0d, expected %0d (due %0d, packet waiting %0d)",
              $sampled(desc_take), $sampled(choose_ev && !in_run), $sampled(choice_due),
              $sampled(pkt_valid));

  a_event_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) ev_passed <= 1)
  else $error("ctc_r3: an event or frame waited for %0d packets", $sampled(ev_passed));

  a_packet_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) pkt_passed <= 1)
  else $error("ctc_r3: a packet waited for %0d events or frames", $sampled(pkt_passed));

  // ---------------------------------------------------------------------------
  // Packets on the readout stream
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [`CTC_R3_NUM_W-1:0]  num;
    logic [`CTC_R3_MASK_W-1:0] mask;
    logic [`CTC_BCID_W-1:0]    bcid;
    logic [`CTC_PKF_W-1:0]     flags;
    logic [`CTC_R3_BUF_W-1:0]  buffer;
  } packet_t;

  packet_t taken[$];
  packet_t unit;
  bit      next_pkt;
  bit      in_unit;
  bit      unit_pkt;
  int      unit_words;
  bit      pfree_due;
  logic [`CTC_R3_BUF_W-1:0] pfree_expect;

  wire     pop = m_data_valid && m_data_ready;
  wire     first_word = pop && !in_unit;
  wire     unit_end = pop && in_unit && m_data_last;
  wire     second_word = pop && in_unit && unit_words == 1;

  always @(posedge clk) begin
    if (!rst_n) begin
      taken.delete();
      next_pkt  <= 1'b0;
      in_unit   <= 1'b0;
      pfree_due <= 1'b0;
    end else begin
      if (pkt_take) taken.push_back('{pkt_num, pkt_mask, pkt_bcid, pkt_flags, pkt_buf});
      if (pkt_take) next_pkt <= 1'b1;
      else if (first_word) next_pkt <= 1'b0;
      if (first_word) begin
        in_unit    <= 1'b1;
        unit_pkt   <= next_pkt;
        unit_words <= 1;
        if (next_pkt && taken.size() != 0) unit <= taken.pop_front();
      end else if (pop && in_unit) begin
        unit_words <= unit_words + 1;
        if (m_data_last) in_unit <= 1'b0;
      end
      pfree_due    <= unit_end && unit_pkt;
      pfree_expect <= unit.buffer;
    end
  end

  a_packet_header0 :
  assert property (@(posedge clk) disable iff (!rst_n) first_word && next_pkt |->
      taken.size() != 0 && m_data == {`CTC_WT_PKT_HDR0, taken[0].mask, taken[0].num})
  else $error("ctc_r3: packet header 0 %h", $sampled(m_data));

  a_unit_header0 :
  assert property (@(posedge clk) disable iff (!rst_n) first_word && !next_pkt |->
      m_data[31:28] == `CTC_WT_HDR0 || m_data[31:28] == `CTC_WT_FRAME_HDR0)
  else $error("ctc_r3: header 0 %h where an event or frame was due", $sampled(m_data));

  a_packet_header1 :
  assert property (@(posedge clk) disable iff (!rst_n) second_word && unit_pkt |->
      m_data == {`CTC_WT_PKT_HDR1, unit.flags, 9'd0, unit.bcid})
  else $error("ctc_r3: packet header 1 %h for R3 %0h", $sampled(m_data), $sampled(unit.num));

  a_packet_trailer :
  assert property (@(posedge clk) disable iff (!rst_n) unit_end && unit_pkt |->
      m_data == {`CTC_WT_TRAILER, unit.num[11:0], 16'(unit_words + 1)})
  else $error("ctc_r3: packet trailer %h for R3 %0h after %0d words", $sampled(m_data), $sampled(unit.num),
              $sampled(unit_words));

  a_buffer_release :
  assert property (@(posedge clk) disable iff (!rst_n) pfree_valid == pfree_due)
  else $error("ctc_r3: buffer release %0d, expected %0d", $sampled(pfree_valid), $sampled(pfree_due));

  a_buffer_released :
  assert property (@(posedge clk) disable iff (!rst_n) pfree_valid |-> pfree_buf == pfree_expect)
  else $error("ctc_r3: buffer %0d released, expected %0d", $sampled(pfree_buf), $sampled(pfree_expect));

endmodule

`ifndef CTC_R3_SVA_UNIT
bind ctc_top ctc_r3_sva u_ctc_r3_sva (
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
    .m_data      (m_data),
    .m_data_valid(m_data_valid),
    .m_data_last (m_data_last),
    .m_data_ready(m_data_ready),
    .clear       (cmd_clear),
    .reg_rd      (reg_rd),
    .reg_addr    (reg_addr),
    .reg_ack     (derand_reg_ack),
    .reg_rdata   (derand_reg_rdata)
);
`endif

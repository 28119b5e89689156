// =============================================================================
// ctc_fv_derand.sv : derandomizer proof harness
// =============================================================================
`include "ctc_defs.vh"

`ifdef FV_ORDER
`define FV_PAIR
`endif
`ifdef FV_STREAM
`define FV_PAIR
`endif

module ctc_fv_derand #(
    parameter N_BOARDS = 4
) (
    input wire clk,

    // Free inputs of the proof
    input wire                               rst_n,
    input wire                               l1a_valid,
    input wire [            `CTC_L1ID_W-1:0] l1a_l1id,
    input wire                               str_valid,
    input wire [       `CTC_FRAME_NUM_W-1:0] str_num,
    input wire [    `CTC_STREAM_SLOTS_W-1:0] stream_slots,
    input wire                               start_valid,
    input wire                               rec_valid,
    input wire [`CTC_REC_W(16*N_BOARDS)-1:0] rec_data,
    input wire [        `CTC_REC_FLAG_W-1:0] rec_flags,
    input wire                               rec_last,
    input wire [            `CTC_BCID_W-1:0] rec_bcid,
    input wire                               rec_bcid_na,
    input wire [        `CTC_BUSY_THR_W-1:0] busy_threshold,
    input wire                               desc_ready,
    input wire                               drd_valid,
    input wire [         `CTC_SLOT_ID_W-1:0] drd_slot,
    input wire [                        2:0] drd_pos,
    input wire                               free_valid,
    input wire [         `CTC_SLOT_ID_W-1:0] free_slot,
    input wire                               clear,
    input wire                               reg_rd,
    input wire [            `CTC_REG_AW-1:0] reg_addr,
    input wire                               pick,
    input wire [         `CTC_SLOT_ID_W-1:0] watch_slot
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam N_CH = 16 * N_BOARDS;
  localparam REC_W = `CTC_REC_W(N_CH);
  localparam L1ID_W = `CTC_L1ID_W;
  localparam SLOT_W = `CTC_SLOT_ID_W;
  localparam SLOTS = `CTC_SLOTS;
  localparam COUNT_W = `CTC_RUN_CNT_W;
  localparam PEND_ADDR_W = 5;
  localparam PEND_DEPTH = 1 << PEND_ADDR_W;
  localparam DESC_ADDR_W = 7;

  // Descriptor entry fields
  localparam D_RUN = 0;
  localparam D_L1ID_LSB = 1;
  localparam D_BUSY = 1 + L1ID_W + `CTC_BCID_W + `CTC_EVF_BUSY;
  localparam D_PAYLOAD_LSB = 1 + L1ID_W + `CTC_BCID_W + `CTC_EVF_W;
  localparam D_SLOT_LSB = D_PAYLOAD_LSB + 3 + 2 * `CTC_WIN_MAX;
  localparam D_FRAME = D_PAYLOAD_LSB + `CTC_RUN_CNT_W;

  localparam [`CTC_PHASE_W-1:0] RELEASE_PHASE = 4'd2;
  localparam [`CTC_PHASE_W-1:0] STREAM_PHASE = 4'd0;
  localparam [`CTC_PHASE_W-1:0] LAST_PHASE = 4'd9;

  // ---------------------------------------------------------------------------
  // Time base
  // ---------------------------------------------------------------------------
  reg                    init_reg = 1'b1;
  reg [`CTC_PHASE_W-1:0] phase_reg;

  always @(posedge clk) begin
    init_reg  <= 1'b0;
    phase_reg <= (phase_reg == LAST_PHASE) ? {`CTC_PHASE_W{1'b0}} : phase_reg + 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Unit under proof
  // ---------------------------------------------------------------------------
  wire                       rec_ready;
  wire                       desc_valid;
  wire [         L1ID_W-1:0] desc_l1id;
  wire [    `CTC_BCID_W-1:0] desc_bcid;
  wire [     `CTC_EVF_W-1:0] desc_flags;
  wire [                2:0] desc_len;
  wire [         SLOT_W-1:0] desc_slot;
  wire [   `CTC_WIN_MAX-1:0] desc_keep;
  wire [   `CTC_WIN_MAX-1:0] desc_xing_only;
  wire [        COUNT_W-1:0] desc_count;
  wire                       desc_frame;
  wire                       drsp_valid;
  wire [          REC_W-1:0] drsp_rec;
  wire [`CTC_REC_FLAG_W-1:0] drsp_flags;
  wire                       busy;
  wire                       reg_ack;
  wire [    `CTC_REG_DW-1:0] reg_rdata;

  ctc_derand #(
      .N_BOARDS(N_BOARDS)
  ) u_derand (
      .clk             (clk),
      .rst_n           (rst_n),
      .i_phase         (phase_reg),
      .s_l1a_valid     (l1a_valid),
      .s_l1a_l1id      (l1a_l1id),
      .s_str_valid     (str_valid),
      .s_str_num       (str_num),
      .s_rec_valid     (rec_valid),
      .s_rec_ready     (rec_ready),
      .s_rec           (rec_data),
      .s_rec_flags     (rec_flags),
      .s_rec_last      (rec_last),
      .s_rec_bcid      (rec_bcid),
      .s_rec_bcid_na   (rec_bcid_na),
      .i_busy_threshold(busy_threshold),
      .i_stream_slots  (stream_slots),
      .s_r3_valid      (1'b0),
      .s_r3_num        (24'd0),
      .s_r3_mask       (4'd0),
      .s_r3_floss      (1'b0),
      .i_r3_buffers    (5'd8),
      .m_pkt_valid     (),
      .m_pkt_ready     (1'b1),
      .m_pkt_num       (),
      .m_pkt_mask      (),
      .m_pkt_bcid      (),
      .m_pkt_flags     (),
      .m_pkt_count     (),
      .m_pkt_buf       (),
      .s_drd_buf       (1'b0),
      .s_pfree_valid   (1'b0),
      .s_pfree_buf     (4'd0),
      .m_desc_valid    (desc_valid),
      .m_desc_ready    (desc_ready),
      .m_desc_l1id     (desc_l1id),
      .m_desc_bcid     (desc_bcid),
      .m_desc_flags    (desc_flags),
      .m_desc_len      (desc_len),
      .m_desc_slot     (desc_slot),
      .m_desc_keep     (desc_keep),
      .m_desc_xing_only(desc_xing_only),
      .m_desc_count    (desc_count),
      .m_desc_frame    (desc_frame),
      .s_drd_valid     (drd_valid),
      .s_drd_slot      (drd_slot),
      .s_drd_pos       (drd_pos),
      .m_drd_valid     (drsp_valid),
      .m_drd_rec       (drsp_rec),
      .m_drd_flags     (drsp_flags),
      .s_free_valid    (free_valid),
      .s_free_slot     (free_slot),
      .s_start_valid   (start_valid),
      .o_busy          (busy),
      .i_clear         (clear),
      .i_reg_rd        (reg_rd),
      .i_reg_addr      (reg_addr),
      .o_reg_ack       (reg_ack),
      .o_reg_rdata     (reg_rdata)
  );

  // ---------------------------------------------------------------------------
  // Internal views
  // ---------------------------------------------------------------------------
  wire                   decide = u_derand.decide;
  wire                   take_slot = u_derand.take_slot;
  wire [     SLOT_W-1:0] alloc_slot = u_derand.alloc_slot;
  wire [      SLOTS-1:0] free_mask = u_derand.u_slots.free_mask_reg;
  wire [       SLOT_W:0] free_count = u_derand.u_slots.free_count_reg;
  wire [      SLOTS-1:0] frame_mask = u_derand.u_slots.frame_mask_reg;
  wire [            4:0] frames_held = u_derand.u_slots.frames_held_reg;
  wire [PEND_ADDR_W-1:0] pend_wr = u_derand.pend_wr_ptr_reg;
  wire [PEND_ADDR_W-1:0] pend_dec = u_derand.pend_dec_ptr_reg;
  wire [PEND_ADDR_W-1:0] pend_rd = u_derand.pend_rd_ptr_reg;
  wire [  PEND_ADDR_W:0] pend_count = u_derand.pend_count_reg;
  wire [  PEND_ADDR_W:0] wait_count = u_derand.pend_wait_count_reg;
  wire [  PEND_ADDR_W:0] open_count = pend_count - wait_count;
  wire                   wait_frame = u_derand.pend_frame_reg[pend_dec];
  wire                   rec_done = u_derand.rec_done;
  wire [            2:0] rec_pos = u_derand.rec_pos_reg;
  wire                   enq_valid = u_derand.u_queue.enq_valid_reg;
  wire                   enq_busy = u_derand.u_queue.enq_busy_reg;
  wire                   enq_frame = u_derand.u_queue.enq_frame_reg;
  wire [     SLOT_W-1:0] enq_slot = u_derand.u_queue.enq_slot_reg;
  wire [     L1ID_W-1:0] enq_l1id = u_derand.u_queue.enq_l1id_reg;
  wire                   demote = u_derand.demote;
  wire                   push_single = u_derand.u_queue.push_single;
  wire                   push_run = u_derand.u_queue.push_run;
  wire                   join_run = u_derand.u_queue.join_run;
  wire                   tail_joinable = u_derand.u_queue.tail_joinable;
  wire                   event_busy = u_derand.u_queue.event_busy;
  wire [  DESC_ADDR_W:0] desc_count_q = u_derand.u_queue.desc_count_reg;
  wire [  DESC_ADDR_W:0] ram_count = u_derand.u_queue.ram_count_reg;
  wire [DESC_ADDR_W-1:0] desc_wr = u_derand.u_queue.desc_wr_ptr_reg;
  wire [DESC_ADDR_W-1:0] desc_rd = u_derand.u_queue.desc_rd_ptr_reg;
  wire                   desc_re = u_derand.u_queue.desc_re;
  wire                   desc_pop = u_derand.u_queue.desc_pop;
  wire                   out_valid = u_derand.u_queue.out_valid_reg;
  wire                   tail_run = u_derand.u_queue.tail_run_reg;
  wire [     L1ID_W-1:0] tail_l1id = u_derand.u_queue.tail_l1id_reg;
  wire [     L1ID_W-1:0] tail_next = u_derand.u_queue.tail_next_reg;
  wire [    COUNT_W-1:0] tail_count = u_derand.u_queue.tail_count_reg;

  localparam DESC_W = D_FRAME + 1;

  wire [DESC_ADDR_W-1:0] desc_last = desc_wr - 1'b1;
  wire [     DESC_W-1:0] tail_entry = u_derand.u_queue.u_desc.g_array.memory[desc_last];
  wire [     DESC_W-1:0] out_entry = u_derand.u_queue.u_desc.g_array.rdata_reg;

  // Bit 6 of a frame entry's flags is LOST, never BUSY
  function automatic entry_busy;
    input [DESC_W-1:0] entry;
    begin
      entry_busy = entry[D_BUSY] && !entry[D_FRAME];
    end
  endfunction

  function automatic [COUNT_W-1:0] entry_count;
    input [DESC_W-1:0] entry;
    begin
      entry_count = entry_busy(entry) ?
          entry[D_PAYLOAD_LSB+:COUNT_W] : {{(COUNT_W - 1) {1'b0}}, 1'b1};
    end
  endfunction

  wire [PEND_DEPTH-1:0] pend_drop_bits = u_derand.pend_drop_reg;
  wire [PEND_DEPTH-1:0] pend_frame_bits = u_derand.pend_frame_reg;

  function automatic pend_in_range;
    input [PEND_ADDR_W-1:0] addr;
    input [PEND_ADDR_W-1:0] rd;
    input [PEND_ADDR_W:0] count;
    reg [PEND_ADDR_W-1:0] offset;
    begin
      offset = addr - rd;
      pend_in_range = {1'b0, offset} < count;
    end
  endfunction

  function automatic desc_in_range;
    input [DESC_ADDR_W-1:0] addr;
    input [DESC_ADDR_W-1:0] rd;
    input [DESC_ADDR_W:0] count;
    reg [DESC_ADDR_W-1:0] offset;
    begin
      offset = addr - rd;
      desc_in_range = {1'b0, offset} < count;
    end
  endfunction


  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // The timing unit releases at most one stream request per crossing at
  // phase 0 and one L1A at phase 2. The matcher sends 1 to 5 records per
  // request and leaves at most 32 requests waiting for them. The packer
  // frees only slots that it holds. The ordering proof follows L1As alone,
  // because a frame may lie between two L1A descriptors.
  reg             started_reg = 1'b0;
  reg [SLOTS-1:0] held_reg;

  always @(*) begin
    if (init_reg) assume (!rst_n);
    assume (phase_reg <= LAST_PHASE);
    if (l1a_valid) assume (rst_n && phase_reg == RELEASE_PHASE && pend_count < 6'd32);
    if (str_valid) assume (rst_n && phase_reg == STREAM_PHASE && pend_count < 6'd32);
`ifdef FV_ORDER
    assume (!str_valid);
`else
    // A frame enters the queue below entry 112. That follows from the limit
    // of 112 waiting requests, which needs the packer's header count and is
    // checked in simulation, so it is taken as given here.
    if (rst_n && enq_valid && enq_frame) assume (desc_count_q < 8'd112);
`endif
    if (rec_valid && rec_pos == 3'd4) assume (rec_last);
    if (rst_n && (l1a_valid || str_valid)) assume (&u_derand.o_admit);
    if (free_valid) assume (held_reg[free_slot]);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      started_reg <= 1'b1;
      held_reg    <= {SLOTS{1'b0}};
    end else begin
      held_reg <= (held_reg & ~(free_valid ? ({{(SLOTS - 1) {1'b0}}, 1'b1} << free_slot) : {SLOTS{1'b0}}))
          | ((desc_pop && (desc_frame || !desc_flags[`CTC_EVF_BUSY])) ?
          ({{(SLOTS - 1) {1'b0}}, 1'b1} << desc_slot) :
          {SLOTS{1'b0}});
    end
  end

  wire checking = started_reg && rst_n;

  // ---------------------------------------------------------------------------
  // Two consecutive requests followed through the unit
  // ---------------------------------------------------------------------------
  // The first is any request (pick), the second the request after it. Every
  // consecutive pair is covered because pick is free. The ordering proof
  // takes L1As only. The stream proof takes stream requests as well, and a
  // second that is decided lost is let go for the request after it, so the
  // second is always the next request that sends a descriptor.
  localparam [2:0] AT_NONE = 3'd0;
  localparam [2:0] AT_WAIT = 3'd1;
  localparam [2:0] AT_PEND = 3'd2;
  localparam [2:0] AT_ENQ = 3'd3;
  localparam [2:0] AT_DESC = 3'd4;
  localparam [2:0] AT_OUT = 3'd5;
  localparam [2:0] AT_GONE = 3'd6;
  localparam [2:0] AT_LOST = 3'd7;

  reg  expect_next_reg;
  wire take_first;
  wire take_second;
  wire frame_lost = u_derand.u_slots.frame_lost;

`ifdef FV_STREAM
  wire              arrive_any = l1a_valid || str_valid;
  wire [L1ID_W-1:0] arrive_id = str_valid ? str_num : l1a_l1id;
`else
  wire              arrive_any = l1a_valid;
  wire [L1ID_W-1:0] arrive_id = l1a_l1id;
`endif

  genvar e;
  generate
    for (e = 0; e < 2; e = e + 1) begin : g_pair
      reg  [            2:0] at_reg;
      reg  [     L1ID_W-1:0] id_reg;
      reg  [PEND_ADDR_W-1:0] pend_addr_reg;
      reg  [DESC_ADDR_W-1:0] desc_addr_reg;
      reg  [    COUNT_W-1:0] offset_reg;
      reg                    frame_reg;

      wire                   take = (e == 0) ? take_first : take_second;

      always @(posedge clk) begin
        if (!rst_n) begin
          at_reg <= AT_NONE;
        end else begin
          case (at_reg)
            AT_NONE: begin
              if (take) begin
                at_reg        <= AT_WAIT;
                id_reg        <= arrive_id;
                frame_reg     <= str_valid;
                pend_addr_reg <= pend_wr;
              end
            end
            AT_WAIT: begin
              if (decide && pend_dec == pend_addr_reg) begin
                if (frame_lost) at_reg <= (e == 0) ? AT_LOST : AT_NONE;
                else at_reg <= AT_PEND;
              end
            end
            AT_PEND: begin
              if (rec_done && pend_rd == pend_addr_reg) at_reg <= AT_ENQ;
            end
            AT_ENQ: begin
              at_reg <= AT_DESC;
              if (join_run) begin
                desc_addr_reg <= desc_last;
                offset_reg    <= tail_count;
              end else begin
                desc_addr_reg <= desc_wr;
                offset_reg    <= {COUNT_W{1'b0}};
              end
            end
            AT_DESC: begin
              if (desc_re && desc_rd == desc_addr_reg) at_reg <= AT_OUT;
            end
            AT_OUT: begin
              if (desc_pop) at_reg <= AT_GONE;
            end
            default: ;
          endcase
        end
      end
    end
  endgenerate

  wire [            2:0] at1 = g_pair[0].at_reg;
  wire [            2:0] at2 = g_pair[1].at_reg;
  wire [     L1ID_W-1:0] id1 = g_pair[0].id_reg;
  wire [     L1ID_W-1:0] id2 = g_pair[1].id_reg;
  wire [PEND_ADDR_W-1:0] p1 = g_pair[0].pend_addr_reg;
  wire [PEND_ADDR_W-1:0] p2 = g_pair[1].pend_addr_reg;
  wire [DESC_ADDR_W-1:0] d1 = g_pair[0].desc_addr_reg;
  wire [DESC_ADDR_W-1:0] d2 = g_pair[1].desc_addr_reg;
  wire [    COUNT_W-1:0] j1 = g_pair[0].offset_reg;
  wire [    COUNT_W-1:0] j2 = g_pair[1].offset_reg;
  wire                   frame1 = g_pair[0].frame_reg;
  wire                   frame2 = g_pair[1].frame_reg;
  wire [     L1ID_W-1:0] pend1 = u_derand.pend_id_mem[p1];
  wire [     L1ID_W-1:0] pend2 = u_derand.pend_id_mem[p2];
  wire [     DESC_W-1:0] entry1 = u_derand.u_queue.u_desc.g_array.memory[d1];
  wire [     DESC_W-1:0] entry2 = u_derand.u_queue.u_desc.g_array.memory[d2];

  assign take_first  = arrive_any && pick && at1 == AT_NONE;
  assign take_second = arrive_any && at1 != AT_NONE && at1 != AT_LOST && at2 == AT_NONE;

  // A join with an L1ID that does not follow the run loses events by design
  // (RUN_LOST), so the pair is only followed in traces without one.
`ifdef FV_PAIR
  always @(*) begin
    if (rst_n) assume (!(join_run && !tail_joinable));
  end
`endif

  // A descriptor the packer has not taken stays as it is
  localparam OUT_W = L1ID_W + `CTC_EVF_W + SLOT_W + COUNT_W + 1;

  wire [OUT_W-1:0] desc_word = {desc_l1id, desc_flags, desc_slot, desc_count, desc_frame};
  reg              stall_reg = 1'b0;
  reg  [OUT_W-1:0] stall_word_reg;

  always @(posedge clk) begin
    stall_reg      <= rst_n && desc_valid && !desc_ready;
    stall_word_reg <= desc_word;
  end

  // The lost count steps by one for each lost decision and stops at its top
  wire [`CTC_REG_DW-1:0] lost_count = u_derand.u_slots.lost_count_reg;
  wire [`CTC_REG_DW-1:0] lost_from = clear ? {`CTC_REG_DW{1'b0}} : lost_count;
  reg  [`CTC_REG_DW-1:0] lost_expect_reg;
  reg                    lost_known_reg = 1'b0;

  always @(posedge clk) begin
    lost_known_reg  <= rst_n;
    lost_expect_reg <= lost_from + {{(`CTC_REG_DW - 1) {1'b0}}, frame_lost && !(&lost_from)};
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      expect_next_reg <= 1'b0;
    end else begin
      if (at1 == AT_OUT && desc_pop && j1 + 1'b1 == desc_count) expect_next_reg <= 1'b1;
      else if (desc_pop) expect_next_reg <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // One slot followed through the unit
  // ---------------------------------------------------------------------------
  // The watched slot is free and constant, so the proof holds for every slot.
  reg [SLOT_W-1:0] watch_reg;

  always @(posedge clk) watch_reg <= watch_slot;

  always @(*) begin
    if (!init_reg) assume (watch_slot == watch_reg);
  end

  reg                   watch_pend_reg;
  reg                   watch_frame_reg;
  reg [PEND_ADDR_W-1:0] watch_pend_addr_reg;
  reg                   watch_desc_reg;
  reg [DESC_ADDR_W-1:0] watch_desc_addr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      watch_pend_reg <= 1'b0;
      watch_desc_reg <= 1'b0;
    end else begin
      if (take_slot && alloc_slot == watch_slot) begin
        watch_frame_reg     <= u_derand.u_slots.take_frame;
        watch_pend_reg      <= 1'b1;
        watch_pend_addr_reg <= pend_dec;
      end else if (rec_done && pend_rd == watch_pend_addr_reg) begin
        watch_pend_reg <= 1'b0;
      end
      if (push_single && (enq_frame || !event_busy) && enq_slot == watch_slot) begin
        watch_desc_reg      <= 1'b1;
        watch_desc_addr_reg <= desc_wr;
      end else if (desc_re && desc_rd == watch_desc_addr_reg) begin
        watch_desc_reg <= 1'b0;
      end
    end
  end

  wire [SLOT_W-1:0] watch_pend_slot = u_derand.pend_slot_mem[watch_pend_addr_reg];
  wire [DESC_W-1:0] watch_desc_entry = u_derand.u_queue.u_desc.g_array.memory[watch_desc_addr_reg];
  wire watch_free = free_mask[watch_slot];
  wire watch_enq = enq_valid && !enq_busy && enq_slot == watch_slot;
  wire watch_out = out_valid && !entry_busy(
      out_entry
  ) && out_entry[D_SLOT_LSB+:SLOT_W] == watch_slot;
  wire watch_held = held_reg[watch_slot];
  wire [2:0] watch_places = {2'b00, watch_free} + {2'b00, watch_pend_reg} + {2'b00, watch_enq} +
      {2'b00, watch_desc_reg} + {2'b00, watch_out} + {2'b00, watch_held};

  // Where the watched slot is
  wire watch_pend_ok = !watch_pend_reg || (pend_in_range(
      watch_pend_addr_reg, pend_rd, open_count
  ) && !pend_drop_bits[watch_pend_addr_reg] && watch_pend_slot == watch_slot &&
      u_derand.pend_frame_reg[watch_pend_addr_reg] == watch_frame_reg);
  wire watch_desc_ok = !watch_desc_reg || (desc_in_range(
      watch_desc_addr_reg, desc_rd, ram_count
  ) && !entry_busy(
      watch_desc_entry
  ) && !watch_desc_entry[D_RUN] && watch_desc_entry[D_SLOT_LSB+:SLOT_W] == watch_slot);

  // ---------------------------------------------------------------------------
  // Properties at the ports
  // ---------------------------------------------------------------------------
  wire [COUNT_W-1:0] j1_next = j1 + 1'b1;

  always @(*) begin
    if (checking) begin
`ifdef FV_PAIR
      // Ordering and completeness of the descriptor stream
      if (at1 == AT_OUT && desc_pop) begin
        assert (desc_l1id + j1[L1ID_W-1:0] == id1 && j1 < desc_count);
        if (j1_next < desc_count) assert (at2 != AT_NONE && desc_l1id + j1_next[L1ID_W-1:0] == id2);
      end
      if (expect_next_reg && desc_pop) assert (at2 != AT_NONE && desc_l1id == id2);
`endif

`ifdef FV_STREAM
      // A frame has a descriptor of its own and a run holds L1As only
      if (at1 == AT_OUT && desc_pop) begin
        assert (desc_frame == frame1);
        if (frame1) assert (desc_count == {{(COUNT_W - 1) {1'b0}}, 1'b1});
        if (j1_next < desc_count) assert (!frame2);
      end
      if (expect_next_reg && desc_pop) assert (desc_frame == frame2);
`endif

`ifdef FV_OUTCOME
      // A stream request is either given a slot or counted lost
      if (decide) assert (wait_frame ? take_slot != frame_lost : !frame_lost);
      if (lost_known_reg) assert (lost_count == lost_expect_reg);

      // The packer sees each descriptor unchanged until it takes it
      if (stall_reg) assert (desc_valid && desc_word == stall_word_reg);
`endif

`ifdef FV_SLOTS
      // Slots
      if (desc_pop && (desc_frame || !desc_flags[`CTC_EVF_BUSY]) && desc_slot == watch_slot)
        assert (!held_reg[desc_slot]);
      if (take_slot) assert (free_mask[alloc_slot]);
`endif

`ifdef FV_COUNT
      assert (free_count == $countones(free_mask));
      assert (frames_held == $countones(frame_mask));
`endif

      // Queues
      assert (desc_count_q <= 8'd128);
      if (u_derand.u_queue.desc_push) assert (desc_count_q != 8'd128);
      assert (pend_count <= 6'd32);
      assert (u_derand.u_refused.ref_count_reg == 5'd0);
      assert (u_derand.u_refused.run_q_count_reg == 6'd0);
      // With every request admitted no push brings more than one L1A or
      // an L1A without its L1ID, and no run is split
      if (enq_valid) assert (u_derand.u_queue.enq_more_reg == 16'd0 &&
                             u_derand.u_queue.enq_named_more_reg == 16'd0 &&
                             !u_derand.u_queue.enq_l1id_na_reg);
`ifdef FV_PAIR
      assert (!u_derand.u_queue.out_rest_reg);
      if (tail_run) assert (!u_derand.u_queue.tail_flags_reg[`CTC_EVF_L1ID_NA]);
      if (out_valid) assert (!out_entry[D_BUSY - `CTC_EVF_BUSY + `CTC_EVF_L1ID_NA]);
      if (at1 == AT_DESC) assert (!entry1[D_BUSY - `CTC_EVF_BUSY + `CTC_EVF_L1ID_NA]);
      if (at2 == AT_DESC) assert (!entry2[D_BUSY - `CTC_EVF_BUSY + `CTC_EVF_L1ID_NA]);
`endif
    end
  end

  // ---------------------------------------------------------------------------
  // Invariants that make the properties inductive
  // ---------------------------------------------------------------------------
  wire [COUNT_W-1:0] tail_entry_count = entry_count(tail_entry);
  wire [COUNT_W-1:0] out_count = entry_count(out_entry);
  wire [COUNT_W-1:0] count1 = entry_count(entry1);
  wire [COUNT_W-1:0] count2 = entry_count(entry2);
  wire pend_empty = pend_count == 6'd0;
  wire ram_empty = ram_count == 8'd0;

  // Where one L1A of the pair is
  function automatic place_ok;
    input [2:0] at;
    input [L1ID_W-1:0] id;
    input [PEND_ADDR_W-1:0] p;
    input [DESC_ADDR_W-1:0] d;
    input [COUNT_W-1:0] j;
    input [L1ID_W-1:0] pend_entry;
    input [DESC_W-1:0] desc_entry;
    input frame;
    begin
      case (at)
        AT_WAIT:
        place_ok = pend_in_range(p, pend_dec, wait_count) && pend_entry == id &&
            pend_frame_bits[p] == frame;
        AT_PEND:
        place_ok = pend_in_range(p, pend_rd, open_count) && pend_entry == id &&
            pend_frame_bits[p] == frame && !(frame && pend_drop_bits[p]);
        AT_ENQ:
        place_ok = enq_valid && enq_l1id == id && enq_frame == frame && !(frame && enq_busy);
        AT_DESC:
        place_ok = desc_in_range(d, desc_rd, ram_count) &&
            desc_entry[D_L1ID_LSB+:L1ID_W] + j[L1ID_W-1:0] == id && j < entry_count(desc_entry) &&
            desc_entry[D_FRAME] == frame && !(frame && desc_entry[D_RUN]);
        AT_OUT:
        place_ok = out_valid && out_entry[D_L1ID_LSB+:L1ID_W] + j[L1ID_W-1:0] == id &&
            j < out_count && out_entry[D_FRAME] == frame;
        default: place_ok = 1'b1;
      endcase
    end
  endfunction

  // Nothing lies between the pair, and the second never overtakes the first
  wire pend_none = pend_count == 6'd0;
  wire [PEND_ADDR_W-1:0] pend_last = pend_wr - 1'b1;
  wire at2_queued = at2 == AT_WAIT || at2 == AT_PEND;

  // Lost frames may lie between the pair in the request queue. The stream
  // proof shows them lost entry by entry below, so here it only keeps the
  // pair in order.
`ifdef FV_STREAM
  wire [PEND_ADDR_W-1:0] off1 = p1 - pend_rd;
  wire [PEND_ADDR_W-1:0] off2 = p2 - pend_rd;
  wire first_last = 1'b1;
  wire second_next = off2 > off1;
  wire second_head = 1'b1;
  wire pend_clear = 1'b1;
`else
  wire first_last = p1 == pend_last;
  wire second_next = p2 == p1 + 1'b1 && p2 != pend_rd;
  wire second_head = p2 == pend_rd;
  wire pend_clear = pend_none;
`endif

  reg pair_ok;
  always @(*) begin
    pair_ok = 1'b0;
    case (at1)
      AT_NONE: pair_ok = at2 == AT_NONE;
      AT_WAIT: pair_ok = at2 == AT_NONE && p1 == pend_last;
      AT_PEND:
      case (at2)
        AT_NONE: pair_ok = first_last;
        AT_WAIT, AT_PEND: pair_ok = second_next;
        default: pair_ok = 1'b0;
      endcase
      AT_ENQ:
      case (at2)
        AT_NONE: pair_ok = pend_clear;
        AT_WAIT, AT_PEND: pair_ok = second_head;
        default: pair_ok = 1'b0;
      endcase
      AT_DESC:
      case (at2)
        AT_NONE: pair_ok = pend_clear && !enq_valid && d1 == desc_last && j1_next == count1;
        AT_WAIT, AT_PEND:
        pair_ok = second_head && !enq_valid && d1 == desc_last && j1_next == count1;
        AT_ENQ: pair_ok = d1 == desc_last && j1_next == count1;
        AT_DESC:
        pair_ok = (d2 == d1 && j2 == j1_next) ||
            (d2 == d1 + 1'b1 && d2 != desc_rd && j2 == {COUNT_W{1'b0}} && j1_next == count1);
        default: pair_ok = 1'b0;
      endcase
      AT_OUT:
      case (at2)
        AT_NONE: pair_ok = ram_empty && pend_clear && !enq_valid && j1_next == out_count;
        AT_WAIT, AT_PEND: pair_ok = ram_empty && second_head && !enq_valid && j1_next == out_count;
        AT_ENQ: pair_ok = ram_empty && j1_next == out_count;
        AT_DESC: pair_ok = d2 == desc_rd && j2 == {COUNT_W{1'b0}} && j1_next == out_count;
        AT_OUT: pair_ok = j2 == j1_next;
        default: pair_ok = 1'b0;
      endcase
      AT_GONE:
      case (at2)
        AT_NONE: pair_ok = expect_next_reg && !out_valid && ram_empty && pend_clear && !enq_valid;
        AT_WAIT, AT_PEND:
        pair_ok = expect_next_reg && !out_valid && ram_empty && second_head && !enq_valid;
        AT_ENQ: pair_ok = expect_next_reg && !out_valid && ram_empty;
        AT_DESC: pair_ok = expect_next_reg && !out_valid && d2 == desc_rd && j2 == {COUNT_W{1'b0}};
        AT_OUT: pair_ok = expect_next_reg && j2 == {COUNT_W{1'b0}};
        AT_GONE: pair_ok = 1'b1;
        default: pair_ok = 1'b0;
      endcase
      AT_LOST: pair_ok = at2 == AT_NONE;
      default: pair_ok = 1'b0;
    endcase
  end

  always @(*) begin
    if (checking) begin
      // Queue pointers and counts
      assert (desc_count_q == ram_count + {7'd0, out_valid});
      assert (ram_count <= 8'd128);
      assert (desc_wr == desc_rd + ram_count[DESC_ADDR_W-1:0]);
      assert (pend_wr == pend_rd + pend_count[PEND_ADDR_W-1:0]);
      // No regional requests reach this harness
      assert (u_derand.pend_r3_reg == {PEND_DEPTH{1'b0}});
      assert (u_derand.pend_pair_reg == {PEND_DEPTH{1'b0}});
      assert (pend_dec == pend_rd + open_count[PEND_ADDR_W-1:0]);
      assert (wait_count <= pend_count);
      assert (wait_count <= 6'd1);
      if (wait_count != 6'd0)
        assert (wait_frame ? phase_reg == 4'd1 : (phase_reg >= 4'd3 && phase_reg <= 4'd8));
      // The decision registers hold the entry at the decision pointer
      if (wait_count != 6'd0) begin
        assert (u_derand.dec_frame_reg == wait_frame);
        assert (u_derand.dec_r3_reg == u_derand.pend_r3_reg[pend_dec]);
        assert (u_derand.dec_pair_reg == u_derand.pend_pair_reg[pend_dec]);
        assert (u_derand.dec_due_reg == u_derand.pend_due_reg[pend_dec]);
      end

      // Busy run at the tail
      if (desc_count_q == 8'd128) assert (tail_run);
`ifdef FV_PAIR
      if (tail_run) assert (tail_next == tail_l1id + tail_count[L1ID_W-1:0]);
      if (tail_run && !ram_empty) assert (!tail_entry[D_FRAME]);
`endif
      if (tail_run)
        assert (u_derand.u_queue.tail_flags_reg[`CTC_EVF_BUSY] && tail_count != {COUNT_W{1'b0}});
      if (tail_run && !ram_empty) begin
        assert (tail_entry[D_RUN] && tail_entry[D_BUSY]);
        assert (tail_entry[D_L1ID_LSB+:L1ID_W] == tail_l1id);
        assert (tail_entry[D_PAYLOAD_LSB+:COUNT_W] == tail_count);
      end

`ifdef FV_PAIR
      // The pair
      if (!expect_next_reg) assert (at1 != AT_GONE || at2 == AT_GONE);
      if (expect_next_reg) assert (at1 == AT_GONE && at2 != AT_GONE);
      assert (place_ok(at1, id1, p1, d1, j1, pend1, entry1, frame1));
      assert (place_ok(at2, id2, p2, d2, j2, pend2, entry2, frame2));
      assert (pair_ok);
`endif

`ifdef FV_STREAM
      if (enq_valid && enq_frame) assert (!enq_busy);
`endif

`ifdef FV_SLOTS
      // The watched slot is in exactly one place
      assert (watch_places == 3'd1);
      assert (watch_pend_ok);
      assert (frame_mask[watch_slot] == (watch_frame_reg && !watch_free));
      if (watch_enq) assert (enq_frame == watch_frame_reg);
      if (enq_valid && enq_frame) assert (!enq_busy);
      assert (watch_desc_ok);
`endif
    end
  end

  // The count proof takes as given what the slot proof shows for every slot:
  // a slot held by the packer or waiting at the enqueue stage is not free.
`ifdef FV_COUNT
  wire enq_slotted = enq_valid && !enq_busy;

  always @(*) begin
    if (rst_n) begin
      assume (!(held_reg & free_mask));
      if (enq_slotted) assume (!free_mask[enq_slot] && !held_reg[enq_slot]);
      assume (!(frame_mask & free_mask));
      if (enq_slotted) assume (frame_mask[enq_slot] == enq_frame);
    end
  end
`endif

`ifdef FV_PAIR
  genvar na;
  generate
    for (na = 0; na < (1 << DESC_ADDR_W); na = na + 1) begin : g_no_l1id_na
      localparam [DESC_ADDR_W-1:0] ADDR = na;
      wire [DESC_W-1:0] entry = u_derand.u_queue.u_desc.g_array.memory[na];
      always @(*) begin
        if (checking && desc_in_range(ADDR, desc_rd, ram_count))
          assert (!entry[D_BUSY - `CTC_EVF_BUSY + `CTC_EVF_L1ID_NA]);
      end
    end
  endgenerate
`endif

`ifdef FV_ORDER
  // Stale descriptor entries may hold frame bits, so only the entries of
  // the pair and the run at the tail are shown to be free of them
  genvar o;
  generate
    for (o = 0; o < PEND_DEPTH; o = o + 1) begin : g_order_pend
      localparam [PEND_ADDR_W-1:0] ADDR = o;
      always @(*) begin
        if (checking && pend_in_range(ADDR, pend_rd, pend_count))
          assert (!u_derand.pend_frame_reg[o]);
      end
    end
  endgenerate

  always @(*) begin
    if (checking) begin
      if (enq_valid) assert (!enq_frame);
      if (at1 == AT_DESC) assert (!entry1[D_FRAME]);
      if (at2 == AT_DESC) assert (!entry2[D_FRAME]);
      if (at1 == AT_OUT || at2 == AT_OUT) assert (!out_entry[D_FRAME]);
      assert (frame_mask == {SLOTS{1'b0}});
    end
  end
`endif

`ifdef FV_STREAM
  // Every request queued between the pair is a lost frame
  wire first_queued = at1 == AT_WAIT || at1 == AT_PEND;
  wire first_left = at1 == AT_ENQ || at1 == AT_DESC || at1 == AT_OUT || at1 == AT_GONE;

  genvar g;
  generate
    for (g = 0; g < PEND_DEPTH; g = g + 1) begin : g_stream_gap
      localparam [PEND_ADDR_W-1:0] ADDR = g;
      wire [PEND_ADDR_W-1:0] offset = ADDR - pend_rd;
      wire after_first = first_queued ? offset > off1 : first_left;
      wire before_second = at2_queued ? offset < off2 : at2 == AT_NONE;
      always @(*) begin
        if (checking && {1'b0, offset} < pend_count && after_first && before_second)
          assert (pend_frame_bits[g] && pend_drop_bits[g] && {1'b0, offset} < open_count);
      end
    end
  endgenerate
`endif

  // No other queue entry holds the watched slot
`ifdef FV_SLOTS
  genvar a;
  generate
    for (a = 0; a < (1 << PEND_ADDR_W); a = a + 1) begin : g_pend_entry
      localparam [PEND_ADDR_W-1:0] ADDR = a;
      wire [SLOT_W-1:0] entry_slot = u_derand.pend_slot_mem[a];
      always @(*) begin
        if (checking && pend_in_range(
                ADDR, pend_rd, open_count
            ) && !pend_drop_bits[a] && entry_slot == watch_slot)
          assert (watch_pend_reg && watch_pend_addr_reg == ADDR);
      end
    end
    for (a = 0; a < (1 << DESC_ADDR_W); a = a + 1) begin : g_desc_entry
      localparam [DESC_ADDR_W-1:0] ADDR = a;
      wire [DESC_W-1:0] entry = u_derand.u_queue.u_desc.g_array.memory[a];
      always @(*) begin
        if (checking && desc_in_range(ADDR, desc_rd, ram_count) && !entry_busy(entry)) begin
          assert (!entry[D_RUN]);
          if (entry[D_SLOT_LSB+:SLOT_W] == watch_slot)
            assert (watch_desc_reg && watch_desc_addr_reg == ADDR);
        end
      end
    end
  endgenerate
`endif

endmodule

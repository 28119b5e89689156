// =============================================================================
// ctc_fv_pack.sv : packer proof harness
// =============================================================================
`include "ctc_defs.vh"

module ctc_fv_pack #(
    parameter N_BOARDS  = 4,
    parameter READ_HOLD = 0
) (
    input wire clk,

    // Free inputs of the proof
    input wire                               rst_n,
    input wire                               desc_valid,
    input wire [            `CTC_L1ID_W-1:0] desc_l1id,
    input wire [            `CTC_BCID_W-1:0] desc_bcid,
    input wire [             `CTC_EVF_W-1:0] desc_flags,
    input wire [                        2:0] desc_len,
    input wire [         `CTC_SLOT_ID_W-1:0] desc_slot,
    input wire [           `CTC_WIN_MAX-1:0] desc_keep,
    input wire [           `CTC_WIN_MAX-1:0] desc_xing_only,
    input wire [         `CTC_RUN_CNT_W-1:0] desc_count,
    input wire                               desc_frame,
    input wire [`CTC_REC_W(16*N_BOARDS)-1:0] store_rec,
    input wire [        `CTC_REC_FLAG_W-1:0] store_flags,
    input wire                               store_busy,
    input wire                               data_ready
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam N_CH = 16 * N_BOARDS;
  localparam REC_W = `CTC_REC_W(N_CH);
  localparam L1ID_W = `CTC_L1ID_W;
  localparam SLOT_W = `CTC_SLOT_ID_W;
  localparam COUNT_W = `CTC_RUN_CNT_W;
  localparam WORD_W = `CTC_WORD_W;
  localparam WORDS_W = 16;

  // Words of the longest event: two headers, five records of one crossing
  // word, 32 hit words and two map words each, and the trailer. Each record
  // read can be held for READ_HOLD cycles.
  localparam RECORD_WORDS = 35;
  localparam EVENT_WORDS = 2 + 5 * RECORD_WORDS + 1;
  localparam EVENT_CYCLES = EVENT_WORDS + 5 * READ_HOLD;

  // Sequencer states of the packer
  localparam [2:0] S_HDR0 = 3'd0;
  localparam [2:0] S_HDR1 = 3'd1;
  localparam [2:0] S_XING = 3'd2;
  localparam [2:0] S_HIT = 3'd3;
  localparam [2:0] S_MAP = 3'd4;
  localparam [2:0] S_TRAILER = 3'd5;

  reg init_reg = 1'b1;

  always @(posedge clk) init_reg <= 1'b0;

  // ---------------------------------------------------------------------------
  // Slot store
  // ---------------------------------------------------------------------------
  // The store serves every read in its own cycle, a record write taking the
  // other bank (proved by derand:store), so with READ_HOLD at 0 every read is
  // done at once, whatever store_busy says, and returns free data one cycle
  // later. The data hold until the next read, as at the output of the store.
  wire                       drd_valid;
  wire [         SLOT_W-1:0] drd_slot;
  wire [                2:0] drd_pos;
  reg                        read_held_reg;
  reg  [                3:0] read_age_reg;
  reg                        store_valid_reg;
  reg  [          REC_W-1:0] store_rec_reg;
  reg  [`CTC_REC_FLAG_W-1:0] store_flags_reg;

  wire                       read_wanted = drd_valid || read_held_reg;
  wire                       read_done = read_wanted && (!store_busy || read_age_reg == READ_HOLD);

  always @(posedge clk) begin
    if (!rst_n) begin
      read_held_reg   <= 1'b0;
      read_age_reg    <= 4'd0;
      store_valid_reg <= 1'b0;
    end else begin
      read_held_reg   <= read_wanted && !read_done;
      read_age_reg    <= (read_wanted && !read_done) ? read_age_reg + 4'd1 : 4'd0;
      store_valid_reg <= read_done;
    end
    if (read_done) begin
      store_rec_reg   <= store_rec;
      store_flags_reg <= store_flags;
    end
  end

  // ---------------------------------------------------------------------------
  // Unit under proof
  // ---------------------------------------------------------------------------
  wire              desc_ready;
  wire              free_valid;
  wire [SLOT_W-1:0] free_slot;
  wire              pfree_valid;
  wire [WORD_W-1:0] data;
  wire              start_valid;
  wire              data_valid;
  wire              data_last;

  ctc_pack #(
      .N_BOARDS(N_BOARDS)
  ) u_pack (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_desc_valid    (desc_valid),
      .s_desc_ready    (desc_ready),
      .s_desc_l1id     (desc_l1id),
      .s_desc_bcid     (desc_bcid),
      .s_desc_flags    (desc_flags),
      .s_desc_len      (desc_len),
      .s_desc_slot     (desc_slot),
      .s_desc_keep     (desc_keep),
      .s_desc_xing_only(desc_xing_only),
      .s_desc_count    (desc_count),
      .s_desc_frame    (desc_frame),
      .s_pkt_valid     (1'b0),
      .s_pkt_ready     (),
      .s_pkt_num       ({`CTC_R3_NUM_W{1'b0}}),
      .s_pkt_mask      ({`CTC_R3_MASK_W{1'b0}}),
      .s_pkt_bcid      ({`CTC_BCID_W{1'b0}}),
      .s_pkt_flags     ({`CTC_PKF_W{1'b0}}),
      .s_pkt_count     ({`CTC_COUNT_W{1'b0}}),
      .s_pkt_buf       ({`CTC_R3_BUF_W{1'b0}}),
      .m_drd_buf       (),
      .m_pfree_valid   (pfree_valid),
      .m_pfree_buf     (),
      .m_drd_valid     (drd_valid),
      .m_drd_slot      (drd_slot),
      .m_drd_pos       (drd_pos),
      .s_drd_valid     (store_valid_reg),
      .s_drd_rec       (store_rec_reg),
      .s_drd_flags     (store_flags_reg),
      .m_free_valid    (free_valid),
      .m_free_slot     (free_slot),
      .m_start_valid   (start_valid),
      .m_data          (data),
      .m_data_valid    (data_valid),
      .m_data_last     (data_last),
      .m_data_ready    (data_ready)
  );

  // ---------------------------------------------------------------------------
  // Internal views
  // ---------------------------------------------------------------------------
  wire [        2:0] state = u_pack.state_reg;
  wire               cont = u_pack.cont_reg;
  wire               advance = u_pack.advance;
  wire [        1:0] fifo_count = u_pack.fifo_count_reg;
  wire [ L1ID_W-1:0] ev_l1id = u_pack.ev_l1id_reg;
  wire [COUNT_W-1:0] ev_left = u_pack.ev_left_reg;
  wire [ SLOT_W-1:0] ev_slot = u_pack.ev_slot_reg;
  wire               ev_frame = u_pack.ev_frame_reg;
  wire               ev_busy = u_pack.ev_flags_reg[`CTC_EVF_BUSY] && !ev_frame;
  wire               ev_l1id_na = u_pack.ev_flags_reg[`CTC_EVF_L1ID_NA];
  wire [WORDS_W-1:0] ev_words = u_pack.ev_words_reg;
  wire [        4:0] ev_keep = u_pack.ev_keep_reg;
  wire [        4:0] hit_index = u_pack.hit_index_reg;
  wire               map_index = u_pack.map_index_reg;
  wire               rec_here = u_pack.rec_here_reg;

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // The derandomizer holds a descriptor until it is taken and sends a count
  // of one with every slotted descriptor and every frame. Bit 6 of a frame's
  // flags is LOST, never BUSY.
  wire               desc_take = desc_valid && desc_ready;
  wire               desc_busy = desc_flags[`CTC_EVF_BUSY] && !desc_frame;
  wire               desc_l1id_na = desc_flags[`CTC_EVF_L1ID_NA];
  reg                hold_reg;
  reg  [ L1ID_W-1:0] hold_l1id_reg;
  reg  [COUNT_W-1:0] hold_count_reg;
  reg                hold_busy_reg;
  reg  [ SLOT_W-1:0] hold_slot_reg;
  reg                hold_frame_reg;
  reg                hold_l1id_na_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_reg <= 1'b0;
    end else begin
      hold_reg <= desc_valid && !desc_ready;
    end
    hold_l1id_reg  <= desc_l1id;
    hold_count_reg <= desc_count;
    hold_busy_reg  <= desc_busy;
    hold_slot_reg  <= desc_slot;
    hold_frame_reg <= desc_frame;
    hold_l1id_na_reg <= desc_l1id_na;
  end

  always @(*) begin
    if (init_reg) assume (!rst_n);
    if (desc_valid) begin
      assume (desc_count != {COUNT_W{1'b0}});
      if (!desc_busy) assume (desc_count == {{(COUNT_W - 1) {1'b0}}, 1'b1});
      if (!desc_busy) assume (!desc_l1id_na);
    end
    if (rst_n && hold_reg) begin
      assume (desc_valid && desc_l1id == hold_l1id_reg && desc_count == hold_count_reg);
      assume (desc_busy == hold_busy_reg && desc_slot == hold_slot_reg);
      assume (desc_frame == hold_frame_reg);
      assume (desc_l1id_na == hold_l1id_na_reg);
    end
`ifdef FV_PROGRESS
    if (rst_n) assume (data_ready);
`endif
  end

  // ---------------------------------------------------------------------------
  // Readout stream observer
  // ---------------------------------------------------------------------------
  // The descriptor taken last waits here until its first header 0 leaves.
  reg                next_reg;
  reg  [ L1ID_W-1:0] next_l1id_reg;
  reg  [COUNT_W-1:0] next_count_reg;
  reg                next_busy_reg;
  reg  [ SLOT_W-1:0] next_slot_reg;
  reg                next_frame_reg;
  reg                next_l1id_na_reg;

  // The descriptor whose events are leaving
  reg                in_event_reg;
  reg  [ L1ID_W-1:0] out_l1id_reg;
  reg  [COUNT_W-1:0] out_left_reg;
  reg                out_busy_reg;
  reg                out_l1id_na_reg;
  reg  [ SLOT_W-1:0] out_slot_reg;
  reg                free_due_reg;
  reg                start_due_reg;

  wire               pop = data_valid && data_ready;
  wire [        3:0] word_type = data[31:28];
  wire               first_word = pop && !in_event_reg;
  wire               new_desc = first_word && out_left_reg == {COUNT_W{1'b0}};
  wire [ L1ID_W-1:0] expect_l1id = new_desc ? next_l1id_reg : out_l1id_reg;
  wire [ L1ID_W-1:0] event_l1id = out_l1id_reg - 1'b1;
  wire               expect_l1id_na = new_desc ? next_l1id_na_reg : out_l1id_na_reg;
  wire [        3:0] expect_type = (new_desc && next_frame_reg) ? `CTC_WT_FRAME_HDR0 : `CTC_WT_HDR0;

  always @(posedge clk) begin
    if (!rst_n) begin
      next_reg      <= 1'b0;
      in_event_reg  <= 1'b0;
      out_left_reg  <= {COUNT_W{1'b0}};
      free_due_reg  <= 1'b0;
      start_due_reg <= 1'b0;
    end else begin
      if (desc_take) begin
        next_reg       <= 1'b1;
        next_l1id_reg  <= desc_l1id;
        next_count_reg <= desc_count;
        next_busy_reg  <= desc_busy;
        next_slot_reg  <= desc_slot;
        next_frame_reg <= desc_frame;
        next_l1id_na_reg <= desc_l1id_na;
      end else if (new_desc) begin
        next_reg <= 1'b0;
      end

      if (first_word) begin
        in_event_reg <= 1'b1;
        out_l1id_reg <= expect_l1id + 1'b1;
        if (new_desc) begin
          out_left_reg <= next_count_reg - 1'b1;
          out_busy_reg <= next_busy_reg;
          out_l1id_na_reg <= next_l1id_na_reg;
          out_slot_reg <= next_slot_reg;
        end else begin
          out_left_reg <= out_left_reg - 1'b1;
        end
      end else if (pop && data_last) begin
        in_event_reg <= 1'b0;
      end

      free_due_reg  <= pop && in_event_reg && data_last && !out_busy_reg;
      start_due_reg <= first_word;
    end
  end

  // ---------------------------------------------------------------------------
  // Progress watch
  // ---------------------------------------------------------------------------
  // Cycles since the header 0 of the current event entered the output queue,
  // and cycles of it spent waiting for a held read
  reg                busy_event_reg;
  reg  [WORDS_W-1:0] event_cycles_reg;
  reg  [WORDS_W-1:0] event_waits_reg;
  wire               waiting = state == S_XING && !rec_here && !store_valid_reg;

  wire               event_start = advance && state == S_HDR0;
  wire               event_end = advance && state == S_TRAILER;

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_event_reg   <= 1'b0;
      event_cycles_reg <= {WORDS_W{1'b0}};
    end else if (event_start) begin
      busy_event_reg   <= 1'b1;
      event_cycles_reg <= {{(WORDS_W - 1) {1'b0}}, 1'b1};
      event_waits_reg  <= {WORDS_W{1'b0}};
    end else if (event_end) begin
      busy_event_reg <= 1'b0;
    end else if (busy_event_reg) begin
      event_cycles_reg <= event_cycles_reg + 1'b1;
      if (waiting) event_waits_reg <= event_waits_reg + 1'b1;
    end
  end

  wire checking = !init_reg && rst_n;

  // ---------------------------------------------------------------------------
  // Properties at the ports
  // ---------------------------------------------------------------------------
  always @(*) begin
    if (checking) begin
`ifdef FV_EVENTS
      // Run expansion, in order, one trailer per event
      if (desc_take) assert (!next_reg);
      if (first_word) begin
        assert (word_type == expect_type && !data_last);
        assert (data[27] == expect_l1id_na && data[26:24] == 3'd0);
        assert (data[23:0] == (expect_l1id_na ? {L1ID_W{1'b0}} : expect_l1id));
        if (new_desc) assert (next_reg);
      end
      if (pop && in_event_reg && data_last)
        assert (word_type == `CTC_WT_TRAILER &&
                data[27:16] == (out_l1id_na_reg ? 12'd0 : event_l1id[11:0]));

      // Slots freed once, after the trailer of their event
      if (free_valid) assert (free_due_reg && free_slot == out_slot_reg);
      if (free_due_reg) assert (free_valid);

      // A start pulse follows every header 0 and nothing else
      assert (start_valid == start_due_reg);
`endif

`ifdef FV_PROGRESS
      // A descriptor waiting at an idle packer is taken at once, and the
      // trailer of every event enters the output queue within EVENT_CYCLES
      // cycles of its header 0 and leaves it in the next cycle.
      if (state == S_HDR0 && !cont && desc_valid) assert (desc_ready);
      if (busy_event_reg) assert (event_cycles_reg < EVENT_CYCLES);
      assert (fifo_count <= 2'd1);
`endif
    end
  end

  // ---------------------------------------------------------------------------
  // Invariants that make the properties inductive
  // ---------------------------------------------------------------------------
  wire [2:0] keep_left = {2'b00, ev_keep[0]} + {2'b00, ev_keep[1]} + {2'b00, ev_keep[2]} +
      {2'b00, ev_keep[3]} + {2'b00, ev_keep[4]};
  wire [2:0] records_started = 3'd5 - keep_left;
  wire [WORDS_W-1:0] record_base = 16'd2 + RECORD_WORDS * ({13'd0, records_started} - 16'd1);

  always @(*) begin
    if (checking) begin
      assert (busy_event_reg == (state != S_HDR0));
      assert (state <= S_TRAILER);
      assert (!u_pack.packet_reg);
      if (u_pack.cont_waiting_reg) assert (state == S_HDR0 && cont);
      if (state == S_XING || state == S_HIT || state == S_MAP) assert (keep_left != 3'd5);
      if (state == S_HIT) assert (hit_index <= u_pack.hit_last_reg);
      case (state)
        S_HDR1:    assert (ev_words == 16'd1);
        S_XING:    assert (ev_words <= record_base);
        S_HIT:     assert (ev_words <= record_base + 16'd1 + {11'd0, hit_index});
        S_MAP:     assert (ev_words <= record_base + 16'd33 + {15'd0, map_index});
        S_TRAILER: assert (ev_words <= record_base + RECORD_WORDS);
        default:   ;
      endcase
`ifdef FV_PROGRESS
      if (state == S_XING) assert (rec_here || store_valid_reg || read_held_reg);
      if (read_held_reg)
        assert (state == S_XING && !rec_here && !store_valid_reg && read_age_reg != 4'd0);
      if (waiting) assert (read_held_reg);
      assert (read_age_reg <= READ_HOLD);
      if (!read_held_reg) assert (read_age_reg == 4'd0);
      if (busy_event_reg) begin
        assert (event_cycles_reg == ev_words + event_waits_reg);
        if (read_held_reg)
          assert (event_waits_reg + READ_HOLD + 16'd1 - {12'd0, read_age_reg} <=
              READ_HOLD * {13'd0, records_started});
          else assert (event_waits_reg <= READ_HOLD * {13'd0, records_started});
      end
`endif
    end
  end

  // ---------------------------------------------------------------------------
  // Output queue seen through the observer
  // ---------------------------------------------------------------------------
  // The observer state after the queued words have left must match the
  // sequencer, and each queued word must pass the port checks on its way out.
  localparam FIFO_W = 1 + 1 + 1 + SLOT_W + 1 + WORD_W;
  localparam Q_START = FIFO_W - 1;
  localparam Q_FREE = FIFO_W - 2;
  localparam Q_PFREE = FIFO_W - 3;
  localparam VIEW_W = 1 + L1ID_W + COUNT_W + 1 + 1 + SLOT_W + 1;

  function automatic [VIEW_W-1:0] after_word;
    input [VIEW_W-1:0] view;
    input [FIFO_W-1:0] entry;
    reg               in_event;
    reg [ L1ID_W-1:0] l1id;
    reg [COUNT_W-1:0] left;
    reg               busy;
    reg               l1id_na;
    reg [ SLOT_W-1:0] slot;
    reg               next;
    begin
      {in_event, l1id, left, busy, l1id_na, slot, next} = view;
      if (!in_event) begin
        in_event = 1'b1;
        if (left == {COUNT_W{1'b0}}) begin
          l1id = next_l1id_reg + 1'b1;
          left = next_count_reg - 1'b1;
          busy = next_busy_reg;
          l1id_na = next_l1id_na_reg;
          slot = next_slot_reg;
          next = 1'b0;
        end else begin
          l1id = l1id + 1'b1;
          left = left - 1'b1;
        end
      end else if (entry[WORD_W]) begin
        in_event = 1'b0;
      end
      after_word = {in_event, l1id, left, busy, l1id_na, slot, next};
    end
  endfunction

  function automatic word_ok;
    input [VIEW_W-1:0] view;
    input [FIFO_W-1:0] entry;
    reg               in_event;
    reg [ L1ID_W-1:0] l1id;
    reg [COUNT_W-1:0] left;
    reg               busy;
    reg               l1id_na;
    reg [ SLOT_W-1:0] slot;
    reg               next;
    reg [ L1ID_W-1:0] expected;
    reg               expected_na;
    reg [        3:0] header_type;
    begin
      {in_event, l1id, left, busy, l1id_na, slot, next} = view;
      if (entry[Q_PFREE]) begin
        word_ok = 1'b0;
      end else begin
      expected = (left == {COUNT_W{1'b0}}) ? next_l1id_reg : l1id;
      expected_na = (left == {COUNT_W{1'b0}}) ? next_l1id_na_reg : l1id_na;
      header_type = (left == {COUNT_W{1'b0}} && next_frame_reg) ? `CTC_WT_FRAME_HDR0 : `CTC_WT_HDR0;
      if (!in_event) begin
        word_ok = entry[31:28] == header_type && entry[27] == expected_na &&
            entry[26:24] == 3'd0 && entry[23:0] == (expected_na ? {L1ID_W{1'b0}} : expected) &&
            !entry[WORD_W] &&
            !entry[Q_FREE] && entry[Q_START] && (left != {COUNT_W{1'b0}} || next);
      end else if (entry[WORD_W]) begin
        l1id = l1id - 1'b1;
        word_ok = entry[31:28] == `CTC_WT_TRAILER &&
            entry[27:16] == (l1id_na ? 12'd0 : l1id[11:0]) &&
            entry[Q_FREE] == !busy && !entry[Q_START] &&
            (busy || entry[WORD_W+1+:SLOT_W] == slot);
      end else begin
        word_ok = !entry[Q_FREE] && !entry[Q_START];
      end
      end
    end
  endfunction

  wire [FIFO_W-1:0] queue_head = u_pack.fifo_mem[u_pack.fifo_rd_ptr_reg];
  wire [FIFO_W-1:0] queue_second = u_pack.fifo_mem[!u_pack.fifo_rd_ptr_reg];
  wire [VIEW_W-1:0] view0 = {
    in_event_reg, out_l1id_reg, out_left_reg, out_busy_reg, out_l1id_na_reg, out_slot_reg, next_reg
  };
  wire [VIEW_W-1:0] view1 = (fifo_count != 2'd0) ? after_word(view0, queue_head) : view0;
  wire [VIEW_W-1:0] view2 = (fifo_count == 2'd2) ? after_word(view1, queue_second) : view1;

  wire view_in_event = view2[VIEW_W-1];
  wire [L1ID_W-1:0] view_l1id = view2[VIEW_W-2-:L1ID_W];
  wire [COUNT_W-1:0] view_left = view2[VIEW_W-2-L1ID_W-:COUNT_W];
  wire view_busy = view2[2+SLOT_W];
  wire view_l1id_na = view2[1+SLOT_W];
  wire [SLOT_W-1:0] view_slot = view2[1+:SLOT_W];
  wire view_next = view2[0];

`ifdef FV_EVENTS
  always @(*) begin
    if (checking) begin
      assert (fifo_count <= 2'd2);
      if (cont) assert (!ev_frame);
      assert (u_pack.fifo_wr_ptr_reg == (u_pack.fifo_rd_ptr_reg ^ fifo_count[0]));
      if (fifo_count != 2'd0) assert (word_ok(view0, queue_head));
      if (fifo_count == 2'd2) begin
        assert (word_ok(view1, queue_second));
        if (!in_event_reg) assert (!queue_second[WORD_W]);
        if (!view1[VIEW_W-1]) assert (state == S_HDR1);
      end
      if (fifo_count == 2'd1 && !in_event_reg) assert (state == S_HDR1);
      assert (!view_next);
      assert (view_in_event == (state != S_HDR0));
      if (state != S_HDR0) begin
        assert (view_l1id == ev_l1id + 1'b1 && view_left == ev_left - 1'b1 && view_busy == ev_busy);
        assert (view_l1id_na == ev_l1id_na);
        assert (ev_left != {COUNT_W{1'b0}});
        if (!ev_busy) assert (view_slot == ev_slot && ev_left == {{(COUNT_W - 1) {1'b0}}, 1'b1});
      end else if (cont) begin
        assert (view_l1id == ev_l1id && view_left == ev_left && view_busy == ev_busy);
        assert (view_l1id_na == ev_l1id_na);
        assert (ev_left != {COUNT_W{1'b0}} && ev_busy);
      end else begin
        assert (view_left == {COUNT_W{1'b0}});
      end
      if (state == S_TRAILER && !in_event_reg && fifo_count != 2'd0) assert (!queue_head[WORD_W]);
      assert (free_valid == free_due_reg && !pfree_valid);
      if (free_due_reg) assert (free_slot == out_slot_reg);
      if (next_reg) assert (!in_event_reg || fifo_count != 2'd0);
    end
  end
`endif

endmodule

// =============================================================================
// ctc_fv_r3_pack.sv : packer proof harness of regional readout
// =============================================================================
`include "ctc_defs.vh"

module ctc_fv_r3_pack #(
    parameter N_BOARDS = 4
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
    input wire                               pkt_valid,
    input wire [          `CTC_R3_NUM_W-1:0] pkt_num,
    input wire [         `CTC_R3_MASK_W-1:0] pkt_mask,
    input wire [            `CTC_BCID_W-1:0] pkt_bcid,
    input wire [             `CTC_PKF_W-1:0] pkt_flags,
    input wire [           `CTC_COUNT_W-1:0] pkt_count,
    input wire [          `CTC_R3_BUF_W-1:0] pkt_buf,
    input wire [`CTC_REC_W(16*N_BOARDS)-1:0] store_rec,
    input wire [        `CTC_REC_FLAG_W-1:0] store_flags,
    input wire                               data_ready
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam N_CH = 16 * N_BOARDS;
  localparam REC_W = `CTC_REC_W(N_CH);
  localparam NUM_W = `CTC_R3_NUM_W;
  localparam COUNT_W = `CTC_RUN_CNT_W;
  localparam WORD_W = `CTC_WORD_W;
  localparam WORDS_W = 16;

  reg init_reg = 1'b1;

  always @(posedge clk) init_reg <= 1'b0;

  // ---------------------------------------------------------------------------
  // Slot store
  // ---------------------------------------------------------------------------
  // Every read returns free data in the next cycle, held until the next read
  wire                       drd_valid;
  wire [ `CTC_SLOT_ID_W-1:0] drd_slot;
  wire [                2:0] drd_pos;
  wire                       drd_buf;
  reg                        store_valid_reg;
  reg  [          REC_W-1:0] store_rec_reg;
  reg  [`CTC_REC_FLAG_W-1:0] store_flags_reg;

  always @(posedge clk) begin
    if (!rst_n) store_valid_reg <= 1'b0;
    else store_valid_reg <= drd_valid;
    if (drd_valid) begin
      store_rec_reg   <= store_rec;
      store_flags_reg <= store_flags;
    end
  end

  // ---------------------------------------------------------------------------
  // Unit under proof
  // ---------------------------------------------------------------------------
  wire                      desc_ready;
  wire                      pkt_ready;
  wire                      free_valid;
  wire [`CTC_SLOT_ID_W-1:0] free_slot;
  wire                      pfree_valid;
  wire [ `CTC_R3_BUF_W-1:0] pfree_buf;
  wire                      start_valid;
  wire [        WORD_W-1:0] data;
  wire                      data_valid;
  wire                      data_last;

`ifdef FV_FAULT
  ctc_fv_r3_pack_fault #(
      .N_BOARDS(N_BOARDS),
      .FAULT   (`FV_FAULT)
  ) u_pack (
`else
  ctc_pack #(
      .N_BOARDS(N_BOARDS)
  ) u_pack (
`endif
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
      .s_pkt_valid     (pkt_valid),
      .s_pkt_ready     (pkt_ready),
      .s_pkt_num       (pkt_num),
      .s_pkt_mask      (pkt_mask),
      .s_pkt_bcid      (pkt_bcid),
      .s_pkt_flags     (pkt_flags),
      .s_pkt_count     (pkt_count),
      .s_pkt_buf       (pkt_buf),
      .m_drd_valid     (drd_valid),
      .m_drd_slot      (drd_slot),
      .m_drd_pos       (drd_pos),
      .m_drd_buf       (drd_buf),
      .s_drd_valid     (store_valid_reg),
      .s_drd_rec       (store_rec_reg),
      .s_drd_flags     (store_flags_reg),
      .m_free_valid    (free_valid),
      .m_free_slot     (free_slot),
      .m_pfree_valid   (pfree_valid),
      .m_pfree_buf     (pfree_buf),
      .m_start_valid   (start_valid),
      .m_data          (data),
      .m_data_valid    (data_valid),
      .m_data_last     (data_last),
      .m_data_ready    (data_ready)
  );

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // Both queues hold an offered descriptor until it is taken. An event
  // descriptor counts one event unless it is a busy run, and a busy run
  // counts at least one.
  wire desc_take = desc_valid && desc_ready;
  wire pkt_take = pkt_valid && pkt_ready;
  wire desc_busy = desc_flags[`CTC_EVF_BUSY] && !desc_frame;

  reg                      desc_held_reg;
  reg [COUNT_W-1:0]        desc_count_reg;
  reg                      desc_busy_reg;
  reg                      desc_frame_reg;
  reg                      pkt_held_reg;
  reg [NUM_W-1:0]          pkt_num_reg;
  reg [`CTC_R3_MASK_W-1:0] pkt_mask_reg;
  reg [`CTC_BCID_W-1:0]    pkt_bcid_reg;
  reg [`CTC_PKF_W-1:0]     pkt_flags_reg;
  reg [`CTC_COUNT_W-1:0]   pkt_count_reg;
  reg [`CTC_R3_BUF_W-1:0]  pkt_buf_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      desc_held_reg <= 1'b0;
      pkt_held_reg  <= 1'b0;
    end else begin
      desc_held_reg <= desc_valid && !desc_ready;
      pkt_held_reg  <= pkt_valid && !pkt_ready;
    end
    desc_count_reg <= desc_count;
    desc_busy_reg  <= desc_busy;
    desc_frame_reg <= desc_frame;
    pkt_num_reg    <= pkt_num;
    pkt_mask_reg   <= pkt_mask;
    pkt_bcid_reg   <= pkt_bcid;
    pkt_flags_reg  <= pkt_flags;
    pkt_count_reg  <= pkt_count;
    pkt_buf_reg    <= pkt_buf;
  end

  always @(*) begin
    if (init_reg) assume (!rst_n);
    if (desc_valid) begin
      assume (desc_count != {COUNT_W{1'b0}});
      if (!desc_busy) assume (desc_count == {{(COUNT_W - 1) {1'b0}}, 1'b1});
    end
    if (rst_n && desc_held_reg) begin
      assume (desc_valid && desc_count == desc_count_reg);
      assume (desc_busy == desc_busy_reg && desc_frame == desc_frame_reg);
    end
    if (rst_n && pkt_held_reg) begin
      assume (pkt_valid && pkt_num == pkt_num_reg && pkt_mask == pkt_mask_reg);
      assume (pkt_bcid == pkt_bcid_reg && pkt_flags == pkt_flags_reg);
      assume (pkt_count == pkt_count_reg && pkt_buf == pkt_buf_reg);
    end
  end

  wire checking = !init_reg && rst_n;

  // ---------------------------------------------------------------------------
  // Reference choice at each boundary
  // ---------------------------------------------------------------------------
  // A choice is owed from reset and from every boundary, the first cycle in
  // which a trailer is offered. The next event of a run held since its
  // descriptor's take waits from the cycle after the boundary before it.
  localparam [1:0] U_NONE = 2'd0;
  localparam [1:0] U_EVENT = 2'd1;
  localparam [1:0] U_PKT = 2'd2;

  reg               due_reg;
  reg               last_pkt_reg;
  reg [COUNT_W-1:0] run_left_reg;
  reg               trailer_waiting_reg;
  reg [1:0]         chosen_reg;
  reg [1:0]         ev_passed_reg;
  reg [1:0]         pkt_passed_reg;

  wire              boundary = data_valid && data_last && !trailer_waiting_reg;
  wire              due = due_reg || boundary;
  wire              in_run = run_left_reg != {COUNT_W{1'b0}};
  reg               run_wait_reg;
  wire              ev_wait = in_run ? run_wait_reg : desc_valid;
  wire              pkt_wait = pkt_valid;
  wire              choose_pkt = due && pkt_wait && !(last_pkt_reg && ev_wait);
  wire              choose_ev = due && ev_wait && !choose_pkt;

  always @(posedge clk) begin
    if (!rst_n) begin
      due_reg             <= 1'b1;
      last_pkt_reg        <= 1'b0;
      run_left_reg        <= {COUNT_W{1'b0}};
      run_wait_reg        <= 1'b0;
      trailer_waiting_reg <= 1'b0;
      ev_passed_reg       <= 2'd0;
      pkt_passed_reg      <= 2'd0;
    end else begin
      trailer_waiting_reg <= data_valid && data_last && !data_ready;
      if (choose_pkt || choose_ev) begin
        due_reg      <= 1'b0;
        last_pkt_reg <= choose_pkt;
      end else if (boundary) begin
        due_reg <= 1'b1;
      end
      if (desc_take) run_left_reg <= desc_count - 1'b1;
      else if (choose_ev && in_run) run_left_reg <= run_left_reg - 1'b1;
      if (choose_ev) run_wait_reg <= 1'b0;
      else if (boundary && in_run) run_wait_reg <= 1'b1;

      // Packets passed to a waiting event, and events to a waiting packet
      if (choose_ev) ev_passed_reg <= 2'd0;
      else if (pkt_take && ev_wait && ev_passed_reg != 2'd3) ev_passed_reg <= ev_passed_reg + 1'b1;
      if (choose_pkt) pkt_passed_reg <= 2'd0;
      else if (choose_ev && pkt_wait && pkt_passed_reg != 2'd3) pkt_passed_reg <= pkt_passed_reg + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Readout stream observer
  // ---------------------------------------------------------------------------
  // A packet descriptor taken waits here until its header 0 leaves, and its
  // packet is then the unit in progress until its trailer leaves.
  reg                      next_pkt_reg;
  reg [NUM_W-1:0]          next_num_reg;
  reg [`CTC_R3_MASK_W-1:0] next_mask_reg;
  reg [`CTC_BCID_W-1:0]    next_bcid_reg;
  reg [`CTC_PKF_W-1:0]     next_flags_reg;
  reg [`CTC_R3_BUF_W-1:0]  next_buf_reg;

  reg                      in_unit_reg;
  reg                      unit_pkt_reg;
  reg [NUM_W-1:0]          unit_num_reg;
  reg [`CTC_BCID_W-1:0]    unit_bcid_reg;
  reg [`CTC_PKF_W-1:0]     unit_flags_reg;
  reg [`CTC_R3_BUF_W-1:0]  unit_buf_reg;
  reg [WORDS_W-1:0]        unit_words_reg;
  reg                      pkt_read_reg;

  wire                     pop = data_valid && data_ready;
  wire                     first_word = pop && !in_unit_reg;
  wire                     unit_end = pop && in_unit_reg && data_last;
  wire [3:0]               word_type = data[31:28];

  always @(posedge clk) begin
    if (!rst_n) begin
      chosen_reg   <= U_NONE;
      next_pkt_reg <= 1'b0;
      in_unit_reg  <= 1'b0;
      pkt_read_reg <= 1'b0;
    end else begin
      if (choose_pkt || choose_ev) chosen_reg <= choose_pkt ? U_PKT : U_EVENT;
      else if (first_word) chosen_reg <= U_NONE;

      if (pkt_take) begin
        next_pkt_reg   <= 1'b1;
        next_num_reg   <= pkt_num;
        next_mask_reg  <= pkt_mask;
        next_bcid_reg  <= pkt_bcid;
        next_flags_reg <= pkt_flags;
        next_buf_reg   <= pkt_buf;
        pkt_read_reg   <= 1'b1;
      end else if (first_word) begin
        next_pkt_reg <= 1'b0;
      end
      if (desc_take) pkt_read_reg <= 1'b0;

      if (first_word) begin
        in_unit_reg    <= 1'b1;
        unit_pkt_reg   <= next_pkt_reg;
        unit_num_reg   <= next_num_reg;
        unit_bcid_reg  <= next_bcid_reg;
        unit_flags_reg <= next_flags_reg;
        unit_buf_reg   <= next_buf_reg;
        unit_words_reg <= {{(WORDS_W - 1) {1'b0}}, 1'b1};
      end else if (pop && in_unit_reg) begin
        unit_words_reg <= unit_words_reg + 1'b1;
        if (data_last) in_unit_reg <= 1'b0;
      end
    end
  end

  // Like a slot, a buffer is released in the cycle after its trailer
  // transfers
  reg                     pfree_due_reg;
  reg [`CTC_R3_BUF_W-1:0] pfree_buf_reg;

  always @(posedge clk) begin
    if (!rst_n) pfree_due_reg <= 1'b0;
    else pfree_due_reg <= unit_end && unit_pkt_reg;
    pfree_buf_reg <= unit_buf_reg;
  end

  // A record may be read in the cycle its descriptor is taken
  wire                     read_pkt = pkt_take || (pkt_read_reg && !desc_take);
  wire [`CTC_R3_BUF_W-1:0] read_buf = pkt_take ? pkt_buf : next_pkt_reg ? next_buf_reg : unit_buf_reg;

  wire second_word = pop && in_unit_reg && unit_words_reg == {{(WORDS_W - 2) {1'b0}}, 2'd1};

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always @(*) begin
    if (checking) begin
`ifdef FV_PACKETS
      // Each packet descriptor gives one packet, in the order taken, with
      // its header words, a trailer that counts its words, and the release
      // of its buffer after the trailer
      if (pkt_take) assert (!next_pkt_reg);
      if (first_word) begin
        assert (!data_last);
        if (next_pkt_reg) assert (data == {`CTC_WT_PKT_HDR0, next_mask_reg, next_num_reg});
        else assert (word_type == `CTC_WT_HDR0 || word_type == `CTC_WT_FRAME_HDR0);
      end
      if (second_word && unit_pkt_reg)
        assert (data == {`CTC_WT_PKT_HDR1, unit_flags_reg, 9'd0, unit_bcid_reg});
      if (unit_end && unit_pkt_reg)
        assert (data == {`CTC_WT_TRAILER, unit_num_reg[11:0], unit_words_reg + 1'b1});
      assert (pfree_valid == pfree_due_reg);
      if (pfree_valid) assert (pfree_buf == pfree_buf_reg && !free_valid);

      // Packets read their buffer, and events their slots
      if (drd_valid) assert (drd_buf == read_pkt);
      if (drd_valid && drd_buf) assert (drd_slot == read_buf);
`endif

`ifdef FV_WAIT
      // At a boundary a waiting packet goes first unless a packet was just
      // sent and an event or frame waits. Nothing is taken elsewhere.
      assert (pkt_take == choose_pkt);
      assert (desc_take == (choose_ev && !in_run));
      if (choose_pkt || choose_ev) assert (chosen_reg == U_NONE);
      if (first_word) begin
        if (chosen_reg == U_PKT) assert (word_type == `CTC_WT_PKT_HDR0);
        else assert (chosen_reg == U_EVENT && word_type != `CTC_WT_PKT_HDR0);
      end

      // An event or frame waits for at most one packet, and a packet for at
      // most one event or frame
      assert (ev_passed_reg <= 2'd1);
      assert (pkt_passed_reg <= 2'd1);
`endif
    end
  end

endmodule

// =============================================================================
// tb_derand_ecr_stall.sv : ECRs inside a readout stall
// =============================================================================
`include "ctc_defs.vh"

module tb_derand_ecr_stall #(
    parameter N_BOARDS = 4
);

  localparam N_CH = 16 * N_BOARDS;
  localparam REC_W = `CTC_REC_W(N_CH);
  localparam SLOTS = `CTC_SLOTS;
  localparam DEPTH = `CTC_DESC_DEPTH;
  localparam RUNS_FROM = `CTC_DESC_SINGLE;
  localparam [23:0] ECR_RESET = 24'h6303BB;
  localparam [15:0] A_STATUS = `CTC_A_READOUT_STATUS;
  localparam longint RUN_MAX = 64'hFFFF_FFFF;

  // Stimulus
  localparam FIRST_L1AS = 120;
  localparam ECR_PAIRS = 17;
  localparam L1AS = FIRST_L1AS + 2 * ECR_PAIRS;
  localparam RELEASE_GAP = 200;
  localparam WATCHDOG = 20000;

  // ---------------------------------------------------------------------------
  // Clock, reset and time base
  // ---------------------------------------------------------------------------
  logic         clk = 1'b0;
  logic         rst_n = 1'b0;
  logic   [3:0] phase = 4'd0;
  longint       cycle = 0;

  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic                      l1a_valid = 1'b0;
  logic [              23:0] l1a_l1id = '0;
  logic                      rec_valid = 1'b0;
  wire                       rec_ready;
  logic [         REC_W-1:0] rec_data = '0;
  logic [              11:0] rec_bcid = '0;
  wire                       desc_valid;
  wire                       desc_ready;
  wire  [              23:0] desc_l1id;
  wire  [              11:0] desc_bcid;
  wire  [    `CTC_EVF_W-1:0] desc_flags;
  wire  [               2:0] desc_len;
  wire  [               3:0] desc_slot;
  wire  [  `CTC_WIN_MAX-1:0] desc_keep;
  wire  [  `CTC_WIN_MAX-1:0] desc_xing_only;
  wire  [              31:0] desc_count;
  wire                       desc_frame;
  wire                       drd_valid;
  wire                       drd_buf;
  wire  [               3:0] drd_slot;
  wire  [               2:0] drd_pos;
  wire                       drsp_valid;
  wire  [         REC_W-1:0] drsp_rec;
  wire  [               2:0] drsp_flags;
  wire                       free_valid;
  wire  [               3:0] free_slot;
  wire                       start_valid;
  wire                       pkt_valid;
  wire                       pkt_ready;
  wire  [              23:0] pkt_num;
  wire  [               3:0] pkt_mask;
  wire  [              11:0] pkt_bcid;
  wire  [    `CTC_PKF_W-1:0] pkt_flags;
  wire  [  `CTC_COUNT_W-1:0] pkt_count;
  wire  [ `CTC_R3_BUF_W-1:0] pkt_buf;
  wire                       pfree_valid;
  wire  [ `CTC_R3_BUF_W-1:0] pfree_buf;
  wire                       busy;
  logic                      reg_rd = 1'b0;
  logic [              15:0] reg_addr = '0;
  wire                       reg_ack;
  wire  [              15:0] reg_rdata;
  wire  [              31:0] data;
  wire                       data_valid;
  wire                       data_last;
  logic                      data_ready = 1'b0;

  ctc_derand #(
      .N_BOARDS(N_BOARDS)
  ) u_derand (
      .clk             (clk),
      .rst_n           (rst_n),
      .i_phase         (phase),
      .s_l1a_valid     (l1a_valid),
      .s_l1a_l1id      (l1a_l1id),
      .s_str_valid     (1'b0),
      .s_str_num       (24'd0),
      .s_r3_valid      (1'b0),
      .s_r3_num        (24'd0),
      .s_r3_mask       (4'd0),
      .s_r3_floss      (1'b0),
      .s_rec_valid     (rec_valid),
      .s_rec_ready     (rec_ready),
      .s_rec           (rec_data),
      .s_rec_flags     (3'd0),
      .s_rec_last      (1'b1),
      .s_rec_bcid      (rec_bcid),
      .s_rec_bcid_na   (1'b0),
      .i_busy_threshold(5'd2),
      .i_stream_slots  (5'd8),
      .i_r3_buffers    (5'd8),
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
      .m_pkt_valid     (pkt_valid),
      .m_pkt_ready     (pkt_ready),
      .m_pkt_num       (pkt_num),
      .m_pkt_mask      (pkt_mask),
      .m_pkt_bcid      (pkt_bcid),
      .m_pkt_flags     (pkt_flags),
      .m_pkt_count     (pkt_count),
      .m_pkt_buf       (pkt_buf),
      .s_drd_valid     (drd_valid),
      .s_drd_buf       (drd_buf),
      .s_drd_slot      (drd_slot),
      .s_drd_pos       (drd_pos),
      .m_drd_valid     (drsp_valid),
      .m_drd_rec       (drsp_rec),
      .m_drd_flags     (drsp_flags),
      .s_free_valid    (free_valid),
      .s_free_slot     (free_slot),
      .s_start_valid   (start_valid),
      .s_pfree_valid   (pfree_valid),
      .s_pfree_buf     (pfree_buf),
      .o_busy          (busy),
      .i_clear         (1'b0),
      .i_reg_rd        (reg_rd),
      .i_reg_addr      (reg_addr),
      .o_reg_ack       (reg_ack),
      .o_reg_rdata     (reg_rdata)
  );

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
      .s_pkt_valid     (pkt_valid),
      .s_pkt_ready     (pkt_ready),
      .s_pkt_num       (pkt_num),
      .s_pkt_mask      (pkt_mask),
      .s_pkt_bcid      (pkt_bcid),
      .s_pkt_flags     (pkt_flags),
      .s_pkt_count     (pkt_count),
      .s_pkt_buf       (pkt_buf),
      .m_drd_valid     (drd_valid),
      .m_drd_buf       (drd_buf),
      .m_drd_slot      (drd_slot),
      .m_drd_pos       (drd_pos),
      .s_drd_valid     (drsp_valid),
      .s_drd_rec       (drsp_rec),
      .s_drd_flags     (drsp_flags),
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
  // Scoreboard
  // ---------------------------------------------------------------------------
  int errors = 0;
  int checks = 0;

  function automatic void fail(input string text);
    errors++;
    if (errors <= 20) $error("cycle %0d: %s", cycle, text);
  endfunction

  // ---------------------------------------------------------------------------
  // L1As and the descriptor model
  // ---------------------------------------------------------------------------
  // The model follows the specification's rules at every enqueue cycle, with
  // the entries in use counted from the enqueue cycles and the trailers seen
  // on m_data, never from the design.
  class l1a_item;
    int          index;
    logic [23:0] l1id;
    logic [11:0] bcid;
    bit          busy;
    bit          l1id_na;
    bit          bcid_na;
    longint      release_cycle;
    longint      enqueue_cycle = -1;
  endclass

  class entry_item;
    bit          run;
    bit          l1id_na;
    logic [23:0] first;
    longint      count;
    longint      named;
    longint      enqueue_cycle;
    l1a_item     members      [$];
  endclass

  l1a_item l1as[$];  // in release order
  l1a_item rec_q[$];  // records still to be taken
  entry_item entries[$];  // every entry made, in queue order
  int entries_taken = 0;
  int events_before_taken = 0;  // events of the entries taken
  int trailers_offered = 0;
  bit trailer_waiting = 0;
  int slots_held = 0;
  bit run_lost_model = 0;
  int na_events = 0;
  int named_in_flagged = 0;
  int runs_opened = 0;

  // Counter of released events: an ECR loads ECR_RESET and an L1A of the
  // same crossing takes it
  logic [23:0] event_counter = 24'd0;

  function automatic void judge(l1a_item it, longint at);
    int n;
    entry_item tail;
    entry_item made;
    bit joinable;
    n = entries.size() - entries_taken;
    tail = (entries.size() > 0) ? entries[$] : null;
    if (n > DEPTH) fail($sformatf("model holds %0d entries", n));

    // Demotion of a slotted L1A that would take one of the last two entries
    if (!it.busy && n >= DEPTH - 1) begin
      it.busy = 1;
      slots_held--;
    end
    joinable = tail != null && tail.run && !tail.l1id_na && tail.count < RUN_MAX &&
        it.l1id == 24'(tail.first + tail.count);

    // A join out of sequence at 128 entries flags the run from this L1A on,
    // and the L1As that joined before keep their L1IDs
    if (!it.busy || n < RUNS_FROM) begin
      made = new();
      made.first = it.l1id;
      made.count = 1;
      made.named = 1;
    end else if (joinable || n == DEPTH) begin
      if (!joinable) begin
        tail.l1id_na = 1;
        run_lost_model = 1;
      end
      if (tail.count < RUN_MAX) begin
        tail.count++;
        if (!tail.l1id_na) tail.named++;
        tail.members.push_back(it);
      end
    end else begin
      made = new();
      made.run = 1;
      made.first = it.l1id;
      made.count = 1;
      made.named = 1;
      runs_opened++;
    end
    if (made != null) begin
      made.enqueue_cycle = at;
      made.members.push_back(it);
      entries.push_back(made);
    end
  endfunction

  // The packer takes an entry two cycles after its enqueue, once the trailer
  // of the event before it has been offered
  function automatic void model_takes();
    while (entries_taken < entries.size() &&
           cycle >= entries[entries_taken].enqueue_cycle + 2 &&
           trailers_offered >= events_before_taken) begin
      events_before_taken += int'(entries[entries_taken].count);
      entries_taken++;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  // An L1A is released at (r,3), where the phase input reads 2, and its one
  // window record is offered from the next cycle
  int released = 0;
  int crossing = 0;
  bit traffic = 0;

  function automatic void release_l1a(bit with_ecr);
    l1a_item it;
    it = new();
    it.index = released;
    if (with_ecr) event_counter = ECR_RESET;
    it.l1id = event_counter;
    event_counter = event_counter + 24'd1;
    it.bcid = 12'(100 + released);
    // Slot decision: no trailer transfers while the stall lasts
    it.busy = slots_held >= SLOTS;
    if (!it.busy) slots_held++;
    it.release_cycle = cycle + 1;
    l1as.push_back(it);
    rec_q.push_back(it);
    released++;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      phase <= 4'd0;
    end else begin
      phase <= (phase == 4'd9) ? 4'd0 : phase + 4'd1;
    end
  end

  always @(posedge clk) begin
    l1a_valid <= 1'b0;
    l1a_l1id  <= 24'($urandom);
    if (rst_n && traffic && phase == 4'd1 && released < L1AS) begin
      // 120 L1As, then pairs of an L1A with an ECR and an L1A alone
      release_l1a(released >= FIRST_L1AS && (released - FIRST_L1AS) % 2 == 0);
      l1a_valid <= 1'b1;
      l1a_l1id  <= l1as[$].l1id;
    end
  end

  // ---------------------------------------------------------------------------
  // Output check
  // ---------------------------------------------------------------------------
  int events_seen = 0;
  int word_index = 0;
  logic [31:0] header0;
  logic [31:0] header1;

  function automatic l1a_item expected_event(int k);
    // Entries expand into their members in order
    int seen;
    seen = 0;
    foreach (entries[e]) begin
      if (k < seen + entries[e].members.size()) begin
        l1a_item it;
        it = entries[e].members[k-seen];
        it.l1id_na = entries[e].l1id_na && (k - seen) >= entries[e].named;
        if (entries[e].l1id_na && !it.l1id_na) named_in_flagged++;
        it.bcid_na = entries[e].run && (k - seen) > 0;
        return it;
      end
      seen += entries[e].members.size();
    end
    return null;
  endfunction

  task automatic monitor_word();
    if (word_index == 0) header0 = data;
    if (word_index == 1) header1 = data;
    if (data_last) begin
      if (word_index != 2) fail($sformatf("event %0d of %0d words", events_seen + 1, word_index + 1));
      check_event(data);
      events_seen++;
      word_index = 0;
      if (!header1[27]) slots_held--;
    end else begin
      word_index++;
    end
  endtask

  task automatic check_event(logic [31:0] trailer);
    l1a_item it;
    logic [23:0] want_l1id;
    it = expected_event(events_seen);
    checks++;
    if (it == null) begin
      fail($sformatf("event %0d with no L1A left", events_seen + 1));
      return;
    end
    if (it.index != events_seen) fail($sformatf("event %0d is L1A %0d", events_seen, it.index));
    want_l1id = it.l1id_na ? 24'd0 : it.l1id;
    // Requirement: no event carries an L1ID other than its own L1A's
    if (!header0[27] && header0[23:0] !== it.l1id)
      fail($sformatf("event %0d carries L1ID %h, its L1A took %h", events_seen + 1, header0[23:0],
                     it.l1id));
    // Rule of the descriptor queue: L1ID_NA exactly on the marked run
    if (header0[31:28] !== `CTC_WT_HDR0 || header0[27] !== it.l1id_na ||
        header0[26:24] !== 3'd0 || header0[23:0] !== want_l1id)
      fail($sformatf("event %0d header 0 %h, expected L1ID_NA %0d L1ID %h", events_seen + 1,
                     header0, it.l1id_na, want_l1id));
    if (header1[31:28] !== `CTC_WT_HDR1 || header1[27] !== it.busy ||
        header1[26] !== it.bcid_na || header1[11:0] !== (it.bcid_na ? 12'd0 : it.bcid))
      fail($sformatf("event %0d header 1 %h, expected BUSY %0d BCID_NA %0d BCID %h",
                     events_seen + 1, header1, it.busy, it.bcid_na, it.bcid));
    if (trailer[31:28] !== `CTC_WT_TRAILER || trailer[27:16] !== want_l1id[11:0] ||
        trailer[15:0] !== 16'd3)
      fail($sformatf("event %0d trailer %h, expected L1ID %h and 3 words", events_seen + 1,
                     trailer, want_l1id[11:0]));
    if (it.l1id_na) na_events++;
  endtask

  // One block per cycle, in the order of the rules: trailers offered in the
  // cycle, judgements at its enqueue cycles, then the packer's takes
  always @(posedge clk) begin
    if (rst_n) begin
      if (data_valid && data_last && !trailer_waiting) trailers_offered++;
      trailer_waiting = data_valid && data_last && !data_ready;
      if (data_valid && data_ready) monitor_word();

      foreach (l1as[i]) if (l1as[i].enqueue_cycle == cycle) judge(l1as[i], cycle);
      model_takes();

      // Matcher: one record per L1A in order, offered from the second cycle
      // after the release; the enqueue cycle follows the take
      if (rec_valid && rec_ready) begin
        l1a_item it;
        it = rec_q.pop_front();
        it.enqueue_cycle = cycle + 1;
      end
      if (!rec_valid || rec_ready) begin
        if (rec_q.size() > 0 && cycle >= rec_q[0].release_cycle + 1) begin
          rec_valid <= 1'b1;
          rec_bcid  <= rec_q[0].bcid;
        end else begin
          rec_valid <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  task automatic read_status(input string name, input bit want_run_lost);
    @(posedge clk);
    reg_addr <= A_STATUS;
    reg_rd   <= 1'b1;
    @(posedge clk);
    reg_rd <= 1'b0;
    @(posedge clk);
    checks++;
    if (!reg_ack) fail($sformatf("%s not answered", name));
    else if (reg_rdata[0] !== want_run_lost)
      fail($sformatf("%s RUN_LOST %b, expected %b", name, reg_rdata[0], want_run_lost));
  endtask

  initial begin
    $display("TEST STARTED tb_derand_ecr_stall N_BOARDS=%0d", N_BOARDS);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (20) @(posedge clk);
    read_status("READOUT_STATUS after reset", 0);

    // Readout stalled for every L1A
    traffic = 1;
    while (released < L1AS || rec_q.size() > 0) begin
      @(posedge clk);
      if (cycle > WATCHDOG) break;
    end
    repeat (RELEASE_GAP) @(posedge clk);
    read_status("READOUT_STATUS in the stall", run_lost_model);

    data_ready <= 1'b1;
    while (events_seen < L1AS && cycle <= WATCHDOG) @(posedge clk);
    repeat (50) @(posedge clk);
    read_status("READOUT_STATUS after the stall", run_lost_model);

    if (cycle > WATCHDOG) fail($sformatf("watchdog: %0d of %0d events", events_seen, L1AS));
    if (events_seen != L1AS) fail($sformatf("%0d events for %0d L1As", events_seen, L1AS));
    if (expected_event(L1AS - 1) == null) fail("model lost an L1A");
    // The case must reach the full queue, or it shows nothing
    if (!run_lost_model || na_events == 0 || runs_opened < 16 || named_in_flagged == 0)
      fail($sformatf("stall did not fill the queue: runs opened %0d, L1ID_NA events %0d, named events of flagged runs %0d",
                     runs_opened, na_events, named_in_flagged));

    $display("tb_derand_ecr_stall: events=%0d checks=%0d runs opened=%0d L1ID_NA events=%0d named events of flagged runs=%0d",
             events_seen, checks, runs_opened, na_events, named_in_flagged);
    if (errors == 0) $display("TEST PASSED tb_derand_ecr_stall");
    else $error("TEST FAILED tb_derand_ecr_stall: errors=%0d", errors);
    $finish;
  end

endmodule

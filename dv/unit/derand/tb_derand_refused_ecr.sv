// =============================================================================
// tb_derand_refused_ecr.sv : refused L1As out of sequence behind a backlog
// =============================================================================
`include "ctc_defs.vh"

module tb_derand_refused_ecr #(
    parameter N_BOARDS = 4
);

  localparam N_CH = 16 * N_BOARDS;
  localparam REC_W = `CTC_REC_W(N_CH);
  localparam [15:0] A_STATUS = `CTC_A_READOUT_STATUS;

  // Stimulus: 16 admitted L1As whose records are held back, then refused
  // L1As each out of sequence, as after an ECR
  localparam ADMITTED = 16;
  localparam REFUSED = 20;
  localparam FOLLOW_LIMIT = 15;
  localparam L1AS = ADMITTED + REFUSED;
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
  logic                      data_ready = 1'b1;
  wire  [               2:0] admit;

  ctc_derand #(
      .N_BOARDS(N_BOARDS)
  ) u_derand (
      .clk             (clk),
      .rst_n           (rst_n),
      .i_phase         (phase),
      .s_l1a_valid     (l1a_valid),
      .s_l1a_l1id      (l1a_l1id),
      .o_admit         (admit),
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
  // Expected events, from the stimulus and the run rules of the specification
  // ---------------------------------------------------------------------------
  // Every refused L1A falls behind the same 16 admitted requests, so all its
  // runs share one anchor. The first opens a run, the next 15 open follow-on
  // runs, and the later ones join the last run without their L1IDs.
  logic [23:0] l1id_of  [L1AS];
  bit          refused_of[L1AS];
  bit          na_of    [L1AS];

  function automatic logic [23:0] stimulus_l1id(int index);
    if (index < ADMITTED) return 24'(index);
    return 24'h100000 + 24'(index * 16'h101);
  endfunction

  initial begin
    for (int i = 0; i < L1AS; i++) begin
      l1id_of[i]    = stimulus_l1id(i);
      refused_of[i] = i >= ADMITTED;
      na_of[i]      = i >= ADMITTED + 1 + FOLLOW_LIMIT;
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  // An L1A is released at (r,3), where the phase input reads 2
  int released = 0;
  int recs_sent = 0;
  bit traffic = 0;
  bit records_on = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) phase <= 4'd0;
    else phase <= (phase == 4'd9) ? 4'd0 : phase + 4'd1;
  end

  always @(posedge clk) begin
    l1a_valid <= 1'b0;
    l1a_l1id  <= 24'($urandom);
    if (rst_n && traffic && phase == 4'd1 && released < L1AS) begin
      l1a_valid <= 1'b1;
      l1a_l1id  <= l1id_of[released];
      released++;
    end
  end

  // Admission as the rule gives it: the first 16 are admitted while their
  // records are held back
  always @(posedge clk) begin
    if (rst_n && l1a_valid) begin
      checks++;
      if (admit[1] !== !refused_of[released-1])
        fail($sformatf("L1A %0d admitted %b, expected %b", released - 1, admit[1],
                       !refused_of[released-1]));
    end
  end

  // Matcher: one empty record per admitted L1A, once records are let go
  always @(posedge clk) begin
    if (rst_n) begin
      if (rec_valid && rec_ready) recs_sent++;
      rec_valid <= records_on && recs_sent < ADMITTED;
      rec_bcid  <= 12'(200 + recs_sent);
    end
  end

  // ---------------------------------------------------------------------------
  // Output check
  // ---------------------------------------------------------------------------
  int events_seen = 0;
  int word_index = 0;
  int na_events = 0;
  logic [31:0] header0;
  logic [31:0] header1;

  always @(posedge clk) begin
    if (rst_n && data_valid && data_ready) begin
      if (word_index == 0) header0 = data;
      if (word_index == 1) header1 = data;
      if (data_last) begin
        check_event(data);
        events_seen++;
        word_index = 0;
      end else begin
        word_index++;
      end
    end
  end

  task automatic check_event(logic [31:0] trailer);
    int k;
    logic [23:0] want;
    k = events_seen;
    checks++;
    if (k >= L1AS) begin
      fail($sformatf("event %0d beyond the %0d L1As", k + 1, L1AS));
      return;
    end
    want = na_of[k] ? 24'd0 : l1id_of[k];
    if (header0[31:28] !== `CTC_WT_HDR0 || header0[27] !== na_of[k] || header0[23:0] !== want)
      fail($sformatf("event %0d header 0 %h, expected L1ID_NA %0d L1ID %h", k + 1, header0,
                     na_of[k], want));
    if (header1[31:28] !== `CTC_WT_HDR1 || header1[27] !== refused_of[k] ||
        header1[26] !== refused_of[k])
      fail($sformatf("event %0d header 1 %h, expected BUSY and BCID_NA %0d", k + 1, header1,
                     refused_of[k]));
    if (trailer[31:28] !== `CTC_WT_TRAILER || trailer[27:16] !== want[11:0])
      fail($sformatf("event %0d trailer %h, expected L1ID %h", k + 1, trailer, want[11:0]));
    if (na_of[k]) na_events++;
  endtask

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
    $display("TEST STARTED tb_derand_refused_ecr N_BOARDS=%0d", N_BOARDS);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (20) @(posedge clk);
    read_status("READOUT_STATUS after reset", 0);

    traffic = 1;
    while (released < L1AS && cycle <= WATCHDOG) @(posedge clk);
    repeat (20) @(posedge clk);
    read_status("READOUT_STATUS with runs held", 1);

    records_on = 1;
    while (events_seen < L1AS && cycle <= WATCHDOG) @(posedge clk);
    repeat (50) @(posedge clk);

    if (cycle > WATCHDOG) fail($sformatf("watchdog: %0d of %0d events", events_seen, L1AS));
    if (events_seen != L1AS) fail($sformatf("%0d events for %0d L1As", events_seen, L1AS));
    if (na_events != REFUSED - 1 - FOLLOW_LIMIT)
      fail($sformatf("%0d events with L1ID_NA seen", na_events));

    $display("tb_derand_refused_ecr: events=%0d checks=%0d L1ID_NA events=%0d", events_seen,
             checks, na_events);
    if (errors == 0) $display("TEST PASSED tb_derand_refused_ecr");
    else $error("TEST FAILED tb_derand_refused_ecr: errors=%0d", errors);
    $finish;
  end

endmodule

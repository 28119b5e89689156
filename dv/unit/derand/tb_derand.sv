// =============================================================================
// tb_derand.sv : derandomizer and packer unit test
// =============================================================================
`include "ctc_defs.vh"

module tb_derand #(
    parameter N_BOARDS = 4
);

  localparam N_CH = 16 * N_BOARDS;
  localparam REC_W = `CTC_REC_W(N_CH);
  localparam MAP_WORDS = N_CH / 32;
  localparam SLOTS = 16;
  localparam L1ID_MASK = 32'h00FF_FFFF;

  // Record fields
  localparam R_SLOT = N_CH;
  localparam R_BCID = N_CH + 416;
  localparam R_COUNT = N_CH + 428;
  localparam R_TRUNC = N_CH + 437;
  localparam R_OVF = N_CH + 438;

  localparam F_NODATA = `CTC_REC_FLAG_NODATA;
  localparam F_SBE = `CTC_REC_FLAG_SBE;
  localparam F_DBE = `CTC_REC_FLAG_DBE;

  localparam [15:0] A_STATUS = `CTC_A_READOUT_STATUS;
  localparam [15:0] A_BUSY_CNT = `CTC_A_BUSY_EVENT_CNT;
  localparam [15:0] A_LOST_CNT = `CTC_A_STREAM_LOST_CNT;
  localparam [15:0] A_R3_LOST_CNT = `CTC_A_R3_LOST_CNT;
  localparam R3_LAG = `CTC_R3_COUNT_LAG;

  typedef logic [REC_W-1:0] rec_t;

  // ---------------------------------------------------------------------------
  // Test settings
  // ---------------------------------------------------------------------------
  string mode;
  int    n_l1a;  // L1As to release
  int gap_min, gap_max;  // crossings between L1As
  int win_min, win_max;  // window length range
  int ready_pct;  // m_data_ready probability
  bit ready_alternate;  // ready every other cycle
  int stall_from, stall_to;  // cycles with ready held low
  int pct_nodata, pct_dbe, pct_sbe, pct_ovf;
  int                density;  // 0 mixed, 1 full maps, 2 at 2%
  bit                poisson;  // exponential L1A spacing
  bit                edge_ready;  // trailers placed next to decisions
  bit                check_rate;  // no gap inside an event while ready
  int                resets_wanted;
  int                watchdog_cycles;
  int unsigned       l1id_start;
  bit                ecr_jump;
  bit                run_lost_test;  // ECR storm in a stall, structure checks only
  int                stream_every;  // crossings between stream requests, 0 for none
  bit                l1a_on;  // L1As released at all
  bit                slots_vary;  // STREAM_SLOTS changed during the run
  int                stream_slots_set;
  int unsigned       frame_start;
  bit                check_due;  // no gap while a descriptor waits or a word is due
  bit                hover_limit;  // after the stall, ready only while 112 requests wait
  bit                back_to_back;  // matcher offers every record with no gap
  int                rec_gap_max;  // matcher gap after every record, 0 to this
  int                r3_gap_min, r3_gap_max;  // crossings between R3s, 0 for none
  int                n_r3;  // R3s to release
  int                r3_buffers_set;
  bit                r3_vary;  // R3_BUFFERS changed during the run
  int                pct_floss;  // R3s carrying FRAME_LOSS from the decoder
  int unsigned       r3_num_start;
  bit                check_priority;  // descriptor take cycles and the packet priority
  bit                held_bursts;  // planned bursts of one-cycle crossings

  // ---------------------------------------------------------------------------
  // Clock, reset and time base
  // ---------------------------------------------------------------------------
  logic              clk = 1'b0;
  logic              rst_n = 1'b0;
  logic        [3:0] phase = 4'd0;
  longint            cycle = 0;

  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic             l1a_valid = 1'b0;
  logic [     23:0] l1a_l1id = '0;
  logic             rec_valid = 1'b0;
  wire              rec_ready;
  rec_t             rec_data = '0;
  logic [      2:0] rec_flags = '0;
  logic             rec_last = 1'b0;
  logic [     11:0] rec_bcid = '0;
  logic             rec_bcid_na = 1'b0;
  logic [      4:0] threshold = 5'd2;
  wire              desc_valid;
  wire              desc_ready;
  wire  [     23:0] desc_l1id;
  wire  [     11:0] desc_bcid;
  wire  [`CTC_EVF_W-1:0] desc_flags;
  wire  [      2:0] desc_len;
  wire  [      3:0] desc_slot;
  wire  [      4:0] desc_keep;
  wire  [      4:0] desc_xing_only;
  wire  [     31:0] desc_count;
  wire              desc_frame;
  wire              drd_valid;
  wire  [      3:0] drd_slot;
  wire  [      2:0] drd_pos;
  wire              drsp_valid;
  wire  [REC_W-1:0] drsp_rec;
  wire  [      2:0] drsp_flags;
  wire              free_valid;
  wire  [      3:0] free_slot;
  wire              start_valid;
  logic             str_valid = 1'b0;
  logic [     23:0] str_num = '0;
  logic [      4:0] stream_slots = 5'd8;
  wire              busy;
  logic             clear = 1'b0;
  logic             reg_rd = 1'b0;
  logic [     15:0] reg_addr = '0;
  wire              reg_ack;
  wire  [     15:0] reg_rdata;
  wire  [     31:0] data;
  wire              data_valid;
  wire              data_last;
  logic             data_ready = 1'b0;
  logic             r3_valid = 1'b0;
  logic [     23:0] r3_num = '0;
  logic [      3:0] r3_mask = '0;
  logic             r3_floss = 1'b0;
  logic [      4:0] r3_buffers = 5'd8;
  wire              pkt_valid;
  wire              pkt_ready;
  wire  [     23:0] pkt_num;
  wire  [      3:0] pkt_mask;
  wire  [     11:0] pkt_bcid;
  wire  [      6:0] pkt_flags;
  wire  [      8:0] pkt_count;
  wire  [      3:0] pkt_buf;
  wire              drd_buf;
  wire              pfree_valid;
  wire  [      3:0] pfree_buf;

  ctc_derand #(
      .N_BOARDS(N_BOARDS)
  ) u_derand (
      .clk             (clk),
      .rst_n           (rst_n),
      .i_phase         (phase),
      .s_l1a_valid     (l1a_valid),
      .s_l1a_l1id      (l1a_l1id),
      .s_str_valid     (str_valid),
      .s_str_num       (str_num),
      .s_r3_valid      (r3_valid),
      .s_r3_num        (r3_num),
      .s_r3_mask       (r3_mask),
      .s_r3_floss      (r3_floss),
      .s_rec_valid     (rec_valid),
      .s_rec_ready     (rec_ready),
      .s_rec           (rec_data),
      .s_rec_flags     (rec_flags),
      .s_rec_last      (rec_last),
      .s_rec_bcid      (rec_bcid),
      .s_rec_bcid_na   (rec_bcid_na),
      .i_busy_threshold(threshold),
      .i_stream_slots  (stream_slots),
      .i_r3_buffers    (r3_buffers),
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
      .i_clear         (clear),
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
  // Scoreboard counters
  // ---------------------------------------------------------------------------
  int errors = 0;
  int checks = 0;
  int events_slotted = 0;
  int events_busy = 0;
  int continuations = 0;
  int records_trunc = 0;
  int records_dbe = 0;
  int records_nodata = 0;
  int records_suppressed = 0;
  int records_sbe = 0;
  int records_ovf = 0;
  int busy_checks = 0;
  int rate_checks = 0;
  int reg_checks = 0;
  int resets_done = 0;
  int released = 0;
  int busy_model_count = 0;
  int ecr_checks = 0;
  int intake_checks = 0;
  int reads_met = 0;
  int frames_sent = 0;
  int frames_flagged = 0;
  int lost_by_share = 0;
  int lost_by_slots = 0;
  int lost_by_limit = 0;
  int lost_model = 0;
  int frame_then_l1a = 0;
  int due_checks = 0;
  int waiting_peak = 0;
  int clears_at_decision = 0;
  int limit_edge_taken = 0;
  int limit_edge_lost = 0;
  int r3_released = 0;
  int packets_sent = 0;
  int packets_lost_flag = 0;
  int packets_floss_flag = 0;
  int packets_nodata = 0;
  int packets_dbe = 0;
  int packets_trunc = 0;
  int r3_lost_by_buffers = 0;
  int r3_lost_model = 0;
  bit r3_lost_flag = 0;
  int take_checks = 0;
  int both_waiting_packet = 0;
  int both_waiting_event = 0;
  int packet_waits = 0;
  int buffers_at_one = 0;
  int buffers_at_sixteen = 0;
  int buffer_changes = 0;
  int clears_at_r3 = 0;
  int runs_in_take_check = 0;
  int packet_after_event = 0;
  int event_after_packet = 0;

  task automatic fail(input string text);
    errors++;
    if (errors <= 20) $error("%0t cycle %0d: %s", $time, cycle, text);
  endtask

  // ---------------------------------------------------------------------------
  // L1A items and the event model
  // ---------------------------------------------------------------------------
  class l1a_item;
    int unsigned        l1id;
    int                 win_len;
    int                 win_pre;
    rec_t               rec       [5];
    logic        [ 2:0] flags     [5];
    logic        [11:0] bcid;
    logic               bcid_na;
    longint             start;
    bit                 busy;
    bit                 frame;
    bit                 lost;
    bit                 decided;
    bit                 post_jump;
    bit                 r3;
    logic        [ 3:0] mask;
    bit                 floss;
    bit                 dropped;
    bit                 pkt_lost;
    bit                 pkt_floss;
    longint             xing;
    longint             queued;
    bit                 pair;
    bit                 refused;
    logic        [ 6:0] pkt_flags;
    logic        [ 8:0] pkt_count;
    logic        [11:0] pkt_bcid;
    logic        [ 3:0] pkt_buf;
    logic        [31:0] words     [$];
  endclass

  function automatic int popcount(input logic [N_CH-1:0] map);
    int n = 0;
    for (int c = 0; c < N_CH; c++) n += map[c];
    return n;
  endfunction

  // Random record of a given style
  function automatic void make_record(output rec_t rec, output logic [2:0] flags);
    logic [N_CH-1:0] map;
    int              style;
    int              count;
    int              want;
    int              pct;
    rec   = '0;
    flags = '0;
    map   = '0;
    style = $urandom_range(99);
    if (density == 1) style = 90 + $urandom_range(9);
    if (density == 2) begin
      style = 100;
      want  = -1;
    end
    if (style < 30) begin
      want = 0;
    end else if (style < 60) begin
      want = $urandom_range(1, 4);
    end else if (style < 72) begin
      want = $urandom_range(5, 31);
    end else if (style < 84) begin
      want = $urandom_range(32, 34);
    end else begin
      want = -1;
    end
    if (density == 2) want = -1;
    if (want >= 0) begin
      while (popcount(map) < want) map[$urandom_range(N_CH-1)] = 1'b1;
    end else begin
      pct = (style >= 95) ? 1000 : 10 * $urandom_range(40, 99);
      if (density == 2) pct = 20;
      for (int c = 0; c < N_CH; c++) map[c] = ($urandom_range(999) < pct);
    end
    count = popcount(map);
    rec[N_CH-1:0] = map;
    for (int j = 0; j < 32 && j < count; j++) begin
      logic [12:0] slot;
      slot[5:0] = $urandom_range(39);
      slot[11:6] = $urandom_range(63);
      slot[12] = $urandom_range(1);
      rec[R_SLOT+13*j+:13] = slot;
    end
    rec[R_BCID+:12] = $urandom_range(3563);
    rec[R_COUNT+:9] = count;
    rec[R_TRUNC]    = count > 32;
    rec[R_OVF]      = ($urandom_range(99) < pct_ovf);
    if ($urandom_range(99) < pct_nodata) begin
      rec = '0;
      flags[F_NODATA] = 1'b1;
    end else if ($urandom_range(99) < pct_dbe) begin
      for (int b = 0; b < REC_W; b += 32) rec = (rec << 32) | REC_W'($urandom);
      flags[F_DBE] = 1'b1;
      flags[F_SBE] = $urandom_range(1);
    end else if ($urandom_range(99) < pct_sbe) begin
      flags[F_SBE] = 1'b1;
    end
  endfunction

  // Words of a slotted event, from the event format of the specification
  function automatic void build_slotted(l1a_item it);
    logic nodata, dbe, sbe, trunc, ovf;
    logic [31:0] w;
    nodata = 0;
    dbe = 0;
    sbe = 0;
    trunc = 0;
    ovf = 0;
    for (int p = 0; p < it.win_len; p++) begin
      nodata |= it.flags[p][F_NODATA];
      dbe |= it.flags[p][F_DBE];
      sbe |= it.flags[p][F_SBE];
      if (!it.flags[p][F_DBE]) begin
        trunc |= it.rec[p][R_TRUNC];
        ovf |= it.rec[p][R_OVF];
      end
    end
    it.words.delete();
    if (it.frame) begin
      it.words.push_back({4'h9, 4'h0, it.l1id[23:0]});
      w = {4'hD, it.lost, 1'b0, nodata, dbe, sbe, trunc, ovf, 6'b0, it.win_len[2:0], it.bcid};
    end else begin
      it.words.push_back({4'hA, 4'h0, it.l1id[23:0]});
      w = {4'hB, 1'b0, it.bcid_na, nodata, dbe, sbe, trunc, ovf, 6'b0, it.win_len[2:0], 12'b0};
      if (!it.bcid_na) w[11:0] = it.bcid;
    end
    it.words.push_back(w);
    for (int p = 0; p < it.win_len; p++) begin
      rec_t r;
      int   count;
      r = it.rec[p];
      count = r[R_COUNT+:9];
      if (it.flags[p][F_DBE]) begin
        it.words.push_back({4'hC, p[2:0], 1'b0, 1'b1, 2'b00, 9'd0, 12'd0});
        records_dbe++;
        continue;
      end
      if (count == 0 && !it.flags[p][F_NODATA] && !r[R_OVF]) begin
        records_suppressed++;
        continue;
      end
      if (it.flags[p][F_NODATA]) records_nodata++;
      if (r[R_TRUNC]) records_trunc++;
      if (r[R_OVF]) records_ovf++;
      it.words.push_back({
                         4'hC,
                         p[2:0],
                         it.flags[p][F_NODATA],
                         1'b0,
                         r[R_TRUNC],
                         r[R_OVF],
                         r[R_COUNT+:9],
                         r[R_BCID+:12]
                         });
      begin
        int j = 0;
        for (int c = 0; c < N_CH && j < 32 && j < count; c++) begin
          if (r[c]) begin
            logic [12:0] slot;
            slot = r[R_SLOT+13*j+:13];
            it.words.push_back({4'h8, 3'b000, slot[12], c[7:0], 2'b00, slot[5:0], 2'b00, slot[11:6]
                               });
            j++;
          end
        end
      end
      if (r[R_TRUNC]) begin
        for (int m = 0; m < MAP_WORDS; m++) it.words.push_back(r[32*m+:32]);
      end
    end
    it.words.push_back({4'hE, it.l1id[11:0], 16'(it.words.size() + 1)});
  endfunction

  function automatic void build_busy(l1a_item it);
    logic [31:0] w;
    it.words.delete();
    it.words.push_back({4'hA, 4'h0, it.l1id[23:0]});
    w = {4'hB, 1'b1, it.bcid_na, 5'b0, 6'b0, 3'b000, 12'b0};
    if (!it.bcid_na) w[11:0] = it.bcid;
    it.words.push_back(w);
    it.words.push_back({4'hE, it.l1id[11:0], 16'd3});
  endfunction

  // Region bits of an R3 mask, board by board
  function automatic logic [N_CH-1:0] region_bits(input logic [3:0] mask);
    logic [N_CH-1:0] bits;
    for (int c = 0; c < N_CH; c++) bits[c] = mask[(c/16)%4];
    return bits;
  endfunction

  // Words of a regional readout packet, from the packet format
  function automatic void build_packet(l1a_item it);
    rec_t            r;
    logic            nodata, dbe, sbe, trunc, ovf;
    logic [N_CH-1:0] region;
    logic [    11:0] bcid;
    int              count;
    r      = it.rec[0];
    nodata = it.flags[0][F_NODATA];
    dbe    = it.flags[0][F_DBE];
    sbe    = it.flags[0][F_SBE];
    trunc  = dbe ? 1'b0 : r[R_TRUNC];
    ovf    = dbe ? 1'b0 : r[R_OVF];
    bcid   = (nodata || dbe) ? 12'd0 : r[R_BCID+:12];
    region = region_bits(it.mask);
    it.pkt_flags = {it.pkt_lost, it.pkt_floss, nodata, dbe, sbe, trunc, ovf};
    it.pkt_count = dbe ? 9'd0 : 9'(popcount(r[N_CH-1:0] & region));
    it.pkt_bcid = bcid;
    it.words.delete();
    it.words.push_back({4'h6, it.mask, it.l1id[23:0]});
    it.words.push_back({
                       4'h7, it.pkt_lost, it.pkt_floss, nodata, dbe, sbe, trunc, ovf, 9'd0, bcid
                       });
    if (nodata) packets_nodata++;
    if (dbe) packets_dbe++;
    if (trunc) packets_trunc++;
    if (dbe) begin
      it.words.push_back({4'hC, 3'b000, 1'b0, 1'b1, 2'b00, 9'd0, 12'd0});
    end else begin
      count = r[R_COUNT+:9];
      it.words.push_back({
                         4'hC,
                         3'b000,
                         nodata,
                         1'b0,
                         trunc,
                         ovf,
                         9'(popcount(r[N_CH-1:0] & region)),
                         r[R_BCID+:12]
                         });
      begin
        int j = 0;
        for (int c = 0; c < N_CH && j < 32 && j < count; c++) begin
          if (r[c]) begin
            logic [12:0] slot;
            slot = r[R_SLOT+13*j+:13];
            if (region[c])
              it.words.push_back({4'h8, 3'b000, slot[12], c[7:0], 2'b00, slot[5:0], 2'b00,
                                  slot[11:6]});
            j++;
          end
        end
      end
      if (trunc) begin
        for (int m = 0; m < MAP_WORDS; m++) it.words.push_back(r[32*m+:32] & region[32*m+:32]);
      end
    end
    it.words.push_back({4'hE, it.l1id[11:0], 16'(it.words.size() + 1)});
  endfunction

  // ---------------------------------------------------------------------------
  // Model state
  // ---------------------------------------------------------------------------
  l1a_item match_q[$];  // released, records not all sent
  l1a_item expect_q[$];  // decided, words not all seen
  l1a_item undecided_q[$];  // released, not yet decided
  longint free_q[$];  // trailer transfers of slotted events and frames
  bit free_frame_q[$];  // whether each of them was a frame
  longint start_q[$];  // header-0 transfers
  int in_use = 0;
  int frames_in_use = 0;
  longint waiting_requests = 0;
  bit lost_pending = 0;
  bit stream_lost_flag = 0;
  int free_hist[3];
  int thr_hist[3];
  longint last_trailer = -100;
  int edge_offset = 0;
  int near_free[4];
  int write_run = 0;
  int write_run_max = 0;
  int reads_in_write_run = 0;

  // Packets and buffers
  bit bufs_in_flight[int];  // buffers of packets taken, not yet released
  longint pfree_due_q[$];  // packet trailer transfers owed a release
  logic [3:0] pfree_buf_q[$];
  int pfree_checks = 0;
  l1a_item pkt_expect_q[$];  // R3s with a buffer, words not all seen
  longint pfree_q[$];  // trailer transfers of packets
  int buffers_held = 0;
  bit r3_lost_pending = 0;
  bit r3_floss_pending = 0;

  // Descriptor takes: cycles from which each queue's head waits
  longint ev_wait_q[$];
  longint pk_wait_q[$];
  bit boundary_open = 1;
  bit last_packet = 0;
  bit trailer_offered = 0;
  bit take_kind_q[$];  // 1 for a packet, in take order

  // Output monitor state
  l1a_item cur = null;
  int word_index = 0;
  bit prev_busy = 0;
  int unsigned prev_l1id = 0;
  bit prev_valid = 0;

  // Matcher model state
  int send_index = 0;
  int gap_left = 0;

  // Admission: fewer than 16 admitted requests whose last record has not
  // been taken, counting the ones admitted ahead in the same cycle
  localparam ADMIT_LIMIT = 16;
  int admitted_held = 0;
  int refused_by_kind[3];
  int refused_l1as_decided = 0;
  int intake_holds = 0;

  function automatic void admit(l1a_item it, input int kind);
    if (admitted_held < ADMIT_LIMIT) begin
      admitted_held++;
      match_q.push_back(it);
    end else begin
      it.refused = 1;
      refused_by_kind[kind]++;
    end
  endfunction

  // L1A source state
  int unsigned next_l1id;
  int unsigned next_frame;
  int xing_to_next = 1;
  int xing_to_frame = 1;
  int last_frame_phase_cycle = -1;
  bit traffic_on = 0;
  bit force_l1a = 0;

  // Port phases and crossings. The phase input shows the port phase of the
  // cycle before, and a cut crossing ends early at a wrong-phase strobe.
  int port_phase = 1;
  bit [2:0] zero_hist = 3'b010;
  longint xing_hist[3] = '{0, 0, 0};
  int cut_every_min = 0;
  int cut_every_max = 0;
  int xings_to_cut = 0;
  int cut_len = 0;
  int cut_index = 0;
  int cuts_by_len[10];
  int overdue_decisions = 0;
  bit l1a_pushed_now = 0;

  // Crossing plans: length and requests of each crossing, by index
  typedef struct {
    int len;
    bit stream;
    bit l1a;
    bit r3;
  } plan_t;
  plan_t plan_q[$];  // crossings not yet started
  plan_t plan_of[longint];
  int bursts_planned = 0;
  int held_l1as = 0;
  int held_l1a_pairs = 0;
  int held_frames = 0;
  int held_behind_stream = 0;

  // Register reads
  bit reg_busy = 0;
  longint reg_started;
  logic [15:0] reg_expected;
  logic [15:0] reg_mask;
  bit reg_expect_ack;
  bit reg_check_busy_bit;
  logic reg_busy_at_request;
  string reg_name;

  bit reset_request = 0;
  int reset_cycles_left = 0;

  int since_reset = 0;

  function automatic void flush_model();
    since_reset = 0;
    match_q.delete();
    expect_q.delete();
    free_q.delete();
    free_frame_q.delete();
    start_q.delete();
    undecided_q.delete();
    in_use = 0;
    frames_in_use = 0;
    waiting_requests = 0;
    lost_pending = 0;
    stream_lost_flag = 0;
    lost_model = 0;
    headers_owed = 0;
    port_in_event = 0;
    due_reg = 0;
    cur = null;
    word_index = 0;
    prev_valid = 0;
    send_index = 0;
    busy_model_count = 0;
    admitted_held = 0;
    for (int i = 0; i < 3; i++) free_hist[i] = SLOTS;
    pkt_expect_q.delete();
    pfree_q.delete();
    bufs_in_flight.delete();
    pfree_due_q.delete();
    pfree_buf_q.delete();
    buffers_held = 0;
    r3_lost_pending = 0;
    r3_floss_pending = 0;
    r3_lost_model = 0;
    r3_lost_flag = 0;
    ev_wait_q.delete();
    pk_wait_q.delete();
    boundary_open = 1;
    last_packet = 0;
    trailer_offered = 0;
    take_kind_q.delete();
  endfunction

  function automatic int free_now();
    return SLOTS - in_use;
  endfunction

  // ---------------------------------------------------------------------------
  // Main clocked model
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      phase <= 4'd0;
      port_phase = 1;
      zero_hist = 3'b010;
      xing_hist = '{0, 0, 0};
      cut_len = 0;
      xings_to_cut = 0;
      l1a_valid <= 1'b0;
      str_valid <= 1'b0;
      r3_valid <= 1'b0;
      rec_valid <= 1'b0;
      if (reset_cycles_left > 0) reset_cycles_left--;
      if (reset_cycles_left == 0) begin
        // Access in the first cycle after reset
        rst_n <= 1'b1;
        start_read("READOUT_STATUS first cycle", A_STATUS, 1, 16'h1000, 16'h1F03, 1);
      end
    end else begin
      model_cycle();
    end
  end

  task automatic model_cycle();
    // Slots released two or more cycles ago count again
    while (free_q.size() > 0 && free_q[0] <= cycle - 2) begin
      void'(free_q.pop_front());
      if (free_frame_q.pop_front()) frames_in_use--;
      in_use--;
    end
    while (start_q.size() > 0 && start_q[0] <= cycle - 2) begin
      void'(start_q.pop_front());
      waiting_requests--;
    end
    while (pfree_q.size() > 0 && pfree_q[0] <= cycle - 2) begin
      void'(pfree_q.pop_front());
      buffers_held--;
    end

    l1a_pushed_now = 0;
    check_busy();
    check_intake();
    decide();
    check_take();
    monitor_output();
    check_due_word();
    drive_matcher();
    drive_stream();
    drive_l1a();
    drive_r3();
    drive_ready();
    drive_slots();
    watch_register();
    advance_phase();

    if (reset_request) begin
      reset_request = 0;
      rst_n <= 1'b0;
      reset_cycles_left = $urandom_range(2, 8);
      l1a_valid <= 1'b0;
      str_valid <= 1'b0;
      r3_valid <= 1'b0;
      rec_valid <= 1'b0;
      flush_model();
      next_r3_num = 0;
      xing_to_r3 = 1;
      reg_busy = 0;
      resets_done++;
      force_l1a = l1a_on;
      next_l1id = 0;
      next_frame = 0;
      xing_to_next = 1;
      xing_to_frame = 1;
    end
  endtask

  // Next port cycle: phase 0 after phase 9, or after the last cycle of a
  // crossing cut to cut_len cycles
  task automatic advance_phase();
    int next_phase;
    phase <= 4'(port_phase);
    next_phase = (port_phase == 9 || (cut_len != 0 && port_phase + 1 == cut_len)) ? 0 : port_phase + 1;
    if (next_phase == 0 && cut_len != 0) begin
      cuts_by_len[cut_len]++;
      cut_len = 0;
      xings_to_cut = $urandom_range(cut_every_min, cut_every_max);
    end
    if (next_phase == 0 && cut_every_min != 0 && traffic_on) begin
      if (xings_to_cut <= 0) xings_to_cut = $urandom_range(cut_every_min, cut_every_max);
      xings_to_cut--;
      if (xings_to_cut == 0) begin
        // Cuts at phases 1, 2 and 3 in turn, and at a later phase every fourth
        cut_index++;
        cut_len = (cut_index % 4 == 0) ? $urandom_range(4, 9) : cut_index % 4;
      end
    end
    xing_hist[2] = xing_hist[1];
    xing_hist[1] = xing_hist[0];
    if (next_phase == 0) xing_hist[0]++;
    if (next_phase == 0 && held_bursts && traffic_on) begin
      if (plan_q.size() == 0) plan_burst();
      plan_of[xing_hist[0]] = plan_q.pop_front();
      cut_len = (plan_of[xing_hist[0]].len == 10) ? 0 : plan_of[xing_hist[0]].len;
      if (plan_of.exists(xing_hist[0] - 8)) plan_of.delete(xing_hist[0] - 8);
    end
    zero_hist = {zero_hist[1:0], next_phase == 0};
    port_phase = next_phase;
  endtask

  // Requests planned for a crossing: 0 stream, 1 L1A, 2 R3
  function automatic bit planned(input longint xing, input int kind);
    if (!plan_of.exists(xing)) return 0;
    if (kind == 0) return plan_of[xing].stream;
    if (kind == 1) return plan_of[xing].l1a;
    return plan_of[xing].r3;
  endfunction

  // Full crossings to drain the output, a burst of short crossings, and the
  // full crossing after it. Every burst sits between full crossings, so ten
  // consecutive crossings always include two of full length.
  task automatic plan_burst();
    plan_t burst[$];
    plan_t p;
    int    style;
    int    short_count;
    int    wanted;
    int    decisions_ahead;
    int    pick;
    int    candidates[$];
    int    drain;
    bit    more;

    more  = released < n_l1a || frames_released < n_frames || r3_released < n_r3;
    drain = $urandom_range(5, 8);
    repeat (drain) begin
      p.len = 10;
      p.stream = more && $urandom_range(99) < 30;
      p.l1a = more && $urandom_range(99) < 30;
      p.r3 = p.l1a && $urandom_range(99) < 30;
      plan_q.push_back(p);
    end
    if (!more) return;
    bursts_planned++;

    style = $urandom_range(9);
    if (style < 4) begin
      // Eight one-cycle crossings with every request leave seventeen
      // decisions ahead of the L1A of the full crossing after them. One is
      // left out, so the last of them falls in that L1A's phase cycle. It is
      // never a stream request, which would take nine such crossings. The
      // short crossings carry no R3, so the records keep pace with the
      // decisions and the L1A's record is offered in the cycle after its
      // decision.
      short_count = 8;
      wanted = 16;
    end else if (style < 8) begin
      // The same for the stream request of the full crossing: k one-cycle
      // crossings leave 2k - 2 decisions ahead of it, and k + 1 of them end
      // in its phase cycle
      short_count = $urandom_range(3, 8);
      wanted = short_count + 1;
    end else begin
      short_count = $urandom_range(1, 8);
      wanted = -1;
    end

    for (int j = 0; j < short_count; j++) begin
      p.len = (wanted >= 0 || $urandom_range(99) < 60) ? 1 : $urandom_range(2, 9);
      p.stream = wanted >= 0 || $urandom_range(99) < 60;
      p.l1a = wanted >= 0 || $urandom_range(99) < 60;
      p.r3 = p.l1a && wanted < 0 && $urandom_range(99) < 20;
      burst.push_back(p);
    end
    p.len = 10;
    p.stream = wanted >= 0 || $urandom_range(99) < 50;
    p.l1a = 1;
    p.r3 = $urandom_range(99) < 70;
    burst.push_back(p);

    // Leave out decisions at random. The first two streams start the run of
    // decisions, so they stay, and L1As released behind the stream request
    // in question do not count. L1As are listed as negative places.
    if (wanted >= 0) begin
      for (int j = 2; j < short_count; j++) candidates.push_back(j);
      if (style < 4) candidates.push_back(short_count);
      for (int j = 0; j < short_count - ((style < 4) ? 0 : 2); j++) candidates.push_back(-1 - j);
      candidates.shuffle();
      decisions_ahead = (style < 4) ? 2 * short_count + 1 : 2 * short_count - 2;
      for (int n = 0; n < decisions_ahead - wanted; n++) begin
        pick = candidates[n];
        if (pick >= 0) begin
          burst[pick].stream = 0;
        end else begin
          burst[-1-pick].l1a = 0;
          burst[-1-pick].r3  = 0;
        end
      end
    end

    foreach (burst[j]) plan_q.push_back(burst[j]);
  endtask

  // m_busy must follow the free slot count within 2 cycles
  task automatic check_busy();
    bit expected_now;
    bit stable;
    free_hist[2] = free_hist[1];
    free_hist[1] = free_hist[0];
    free_hist[0] = free_now();
    thr_hist[2]  = thr_hist[1];
    thr_hist[1]  = thr_hist[0];
    thr_hist[0]  = threshold;
    expected_now = free_hist[0] <= thr_hist[0];
    // Demoted events release slots the model does not see
    if (run_lost_test) return;
    // The reset value of m_busy is 0, so the count is followed from there
    since_reset++;
    if (since_reset < 3) return;
    stable = 1;
    for (int i = 1; i < 3; i++) if ((free_hist[i] <= thr_hist[i]) != expected_now) stable = 0;
    if (stable) begin
      busy_checks++;
      if (busy !== expected_now)
        fail($sformatf("m_busy %b, free slots %0d threshold %0d", busy, free_hist[0], thr_hist[0]));
    end
  endtask

  // A record whose L1A has its slot decision is taken in the cycle it is
  // offered, whatever the packer does
  task automatic check_intake();
    if (held_bursts && rec_valid && rec_ready && match_q.size() != 0 && !match_q[0].decided) begin
      fail($sformatf("record of %s %0d taken before the decision",
                     match_q[0].r3 ? "R3" : match_q[0].frame ? "frame" : "L1ID", match_q[0].l1id));
    end
    if (!rec_valid || match_q.size() == 0 || !match_q[0].decided) return;
    intake_checks++;
    // Only refused L1As wait for the records ahead of them, in runs that
    // each hold a record back one cycle
    if (!rec_ready && intake_holds < refused_l1as_decided) begin
      intake_holds++;
      return;
    end
    if (!rec_ready)
      fail($sformatf("record of %s %0d held back after the decision",
                     match_q[0].r3 ? "R3" : match_q[0].frame ? "frame" : "L1ID", match_q[0].l1id));
  endtask

  // Slot decisions in arrival order, one per cycle with an R3 beside the L1A
  // it arrived with. A request is due from the cycle after phase 8 (L1A, R3)
  // or phase 1 (frame) of its crossing r, or from the cycle after (r+1,0)
  // when r ended before that phase, and never before the cycle after it
  // arrived.
  task automatic decide();
    bit done;
    l1a_item ahead;
    // A clear empties the lost counts and flags, and a loss in its cycle counts
    if (clear) begin
      lost_model = 0;
      stream_lost_flag = 0;
      r3_lost_model = 0;
      r3_lost_flag = 0;
    end
    // An R3 is decided in the cycle of the L1A of its crossing, after it
    ahead = (undecided_q.size() != 0) ? undecided_q[0] : null;
    decide_one(done, 0);
    if (done && undecided_q.size() != 0 && undecided_q[0].pair) decide_one(done, 1);
    if (held_bursts) count_held(ahead);
  endtask

  // Coverage of a request that becomes the oldest undecided one in its own
  // phase cycle, behind one decided in that cycle, in a crossing that goes on
  function automatic void count_held(l1a_item ahead);
    l1a_item head;
    if (ahead == null || undecided_q.size() == 0 || undecided_q[0] == ahead) return;
    head = undecided_q[0];
    if (head.r3 || head.queued > cycle || xing_hist[1] != head.xing || port_phase == 0) return;
    if (head.frame && phase == 4'd1) held_frames++;
    if (!head.frame && phase == 4'd8) begin
      held_l1as++;
      if (undecided_q.size() > 1 && undecided_q[1].pair) held_l1a_pairs++;
      if (ahead.frame) held_behind_stream++;
    end
  endfunction

  task automatic decide_one(output bit done, input bit paired);
    l1a_item it;
    bit share_ok, free_ok, limit_ok;
    bit overdue, at_phase;
    done = 0;
    if (undecided_q.size() == 0) return;
    it = undecided_q[0];
    if (cycle < it.queued) return;
    // xing_hist[1] and the phase input describe the cycle before this one
    overdue  = xing_hist[1] > it.xing;
    at_phase = xing_hist[1] == it.xing && phase >= (it.frame ? 4'd1 : 4'd8);
    if (!paired && !overdue && !at_phase) return;
    if (overdue && !at_phase) overdue_decisions++;
    void'(undecided_q.pop_front());
    it.decided = 1;
    done = 1;
    if (it.refused) begin
      // No records and no slot or buffer: a busy event without a BCID, a
      // lost frame or a lost R3
      it.dropped = 1;
      if (it.r3) begin
        r3_lost_pending = 1;
        r3_floss_pending |= it.floss;
        r3_lost_flag = 1;
        if (r3_lost_model < 65535) r3_lost_model++;
      end else if (it.frame) begin
        lost_pending = 1;
        stream_lost_flag = 1;
        if (lost_model < 65535) lost_model++;
      end else begin
        refused_l1as_decided++;
        it.dropped = 0;
        it.busy = 1;
        it.bcid_na = 1;
        build_busy(it);
        if (busy_model_count < 65535) busy_model_count++;
        waiting_requests++;
        expect_q.push_back(it);
      end
      return;
    end
    if (it.r3) begin
      if (r3_buffers == 5'd1) buffers_at_one++;
      if (r3_buffers == 5'd16) buffers_at_sixteen++;
      if (buffers_held < r3_buffers) begin
        it.pkt_lost = r3_lost_pending;
        it.pkt_floss = r3_floss_pending || it.floss;
        r3_lost_pending = 0;
        r3_floss_pending = 0;
        buffers_held++;
        if (it.pkt_lost) packets_lost_flag++;
        if (it.pkt_floss) packets_floss_flag++;
        build_packet(it);
        pkt_expect_q.push_back(it);
      end else begin
        // Record taken and dropped, no word sent
        it.dropped = 1;
        r3_lost_by_buffers++;
        r3_lost_pending = 1;
        r3_floss_pending |= it.floss;
        r3_lost_flag = 1;
        if (r3_lost_model < 65535) r3_lost_model++;
      end
      return;
    end
    if (it.frame) begin
      share_ok = frames_in_use < stream_slots;
      free_ok  = in_use < SLOTS;
      limit_ok = waiting_requests < 112;
      if (share_ok && free_ok && waiting_requests == 111) limit_edge_taken++;
      if (share_ok && free_ok && waiting_requests == 112) limit_edge_lost++;
      if (share_ok && free_ok && limit_ok) begin
        it.lost = lost_pending;
        lost_pending = 0;
        in_use++;
        frames_in_use++;
        waiting_requests++;
        build_slotted(it);
        expect_q.push_back(it);
      end else begin
        // Records are dropped and no word is sent
        it.dropped = 1;
        if (!share_ok) lost_by_share++;
        else if (!free_ok) lost_by_slots++;
        else lost_by_limit++;
        lost_pending = 1;
        stream_lost_flag = 1;
        if (lost_model < 65535) lost_model++;
      end
      return;
    end
    // Coverage of decisions next to a release while every slot was in use
    if (cycle - last_trailer <= 3 && in_use + int'(cycle - last_trailer >= 2) == SLOTS)
      near_free[int'(cycle-last_trailer)]++;
    if (in_use < SLOTS) begin
      it.busy = 0;
      in_use++;
      build_slotted(it);
    end else begin
      it.busy = 1;
      build_busy(it);
      if (busy_model_count < 65535) busy_model_count++;
    end
    waiting_requests++;
    if (waiting_requests > waiting_peak) waiting_peak = int'(waiting_requests);
    expect_q.push_back(it);
  endtask

  // Compare every transferred word with the model
  task automatic monitor_output();
    logic [31:0] want;
    bit is_last;
    // Slot reads are never held, so an event has no gap while ready is high
    if (check_rate && cur != null && data_ready && !data_valid) begin
      rate_gaps++;
      fail("packer gap inside an event");
    end else if (check_rate && cur != null && data_ready) begin
      rate_checks++;
    end
    if (!(data_valid && data_ready)) return;
    if (port_in_event == 0) begin
      if (data[31:28] != 4'h6) start_q.push_back(cycle);
      headers_owed--;
    end
    port_in_event = !data_last;
    if (run_lost_test) begin
      monitor_structure();
      return;
    end
    if (cur == null) begin
      if (data[31:28] == 4'h6) begin
        if (pkt_expect_q.size() == 0) begin
          fail($sformatf("packet word %h with no packet expected", data));
          return;
        end
        cur = pkt_expect_q.pop_front();
      end else begin
        if (expect_q.size() == 0) begin
          fail($sformatf("word %h with no event expected", data));
          return;
        end
        cur = expect_q.pop_front();
      end
      word_index = 0;
      if (check_priority) begin
        checks++;
        if (take_kind_q.size() == 0) fail($sformatf("unit %h sent with no descriptor taken", data));
        else if (take_kind_q.pop_front() != cur.r3)
          fail($sformatf("unit %h sent, the descriptor taken was of the other kind", data));
      end
    end
    want = cur.words[word_index];
    is_last = word_index == cur.words.size() - 1;
    checks++;
    if (!cur.r3 && cur.busy && word_index == 1 && data !== want && prev_valid && prev_busy &&
        (((prev_l1id + 1) & L1ID_MASK) == cur.l1id) &&
        data === {4'hB, 1'b1, 1'b1, 5'b0, 6'b0, 3'b000, 12'b0}) begin
      // Later event of a busy run
      continuations++;
      if (ecr_jump && cur.post_jump && cur.l1id == 0) fail("first L1A after the ECR joined a run");
    end else if (data !== want) begin
      fail($sformatf(
           "%s %0d word %0d: %h expected %h%s",
           cur.r3 ? "R3" : cur.frame ? "frame" : "L1ID",
           cur.l1id,
           word_index,
           data,
           want,
           cur.busy ? " (busy)" : ""
           ));
    end else if (ecr_jump && cur.busy && word_index == 1) begin
      if ((cur.post_jump && cur.l1id == 1) || (!cur.post_jump && cur.l1id == 1001))
        fail($sformatf("L1ID %0d was not merged into a run", cur.l1id));
    end
    if (ecr_jump && cur.busy && word_index == 1 &&
        ((cur.post_jump && cur.l1id <= 1) || (!cur.post_jump && cur.l1id == 1001)))
      ecr_checks++;
    if (data_last !== is_last) fail($sformatf("m_data_last %b on word %0d", data_last, word_index));
    word_index++;
    if (is_last && cur.r3) begin
      packets_sent++;
      pfree_q.push_back(cycle);
      pfree_due_q.push_back(cycle);
      pfree_buf_q.push_back(cur.pkt_buf);
      cur = null;
    end else if (is_last) begin
      if (cur.busy) events_busy++;
      else begin
        if (cur.frame) frames_sent++;
        else events_slotted++;
        if (cur.frame && cur.lost) frames_flagged++;
        free_q.push_back(cycle);
        free_frame_q.push_back(cur.frame);
        last_trailer = cycle;
      end
      prev_valid = 1;
      prev_busy = cur.busy;
      prev_l1id = cur.l1id;
      cur = null;
    end
  endtask

  // Event structure only, for the test in which L1IDs are lost on purpose
  int seen_events = 0;
  int seen_busy = 0;
  bit seen_event_busy;
  int demotions = 0;
  int refused_joins = 0;
  int refused_runs_left = 0;

  task automatic monitor_structure();
    checks++;
    if (word_index == 0 && data[31:28] !== 4'hA) fail($sformatf("event starts with %h", data));
    if (word_index == 1) begin
      if (data[31:28] !== 4'hB) fail($sformatf("second word %h", data));
      seen_event_busy = data[27];
    end
    if (data_last) begin
      if (data[31:28] !== 4'hE || data[15:0] !== 16'(word_index + 1))
        fail($sformatf("trailer %h after %0d words", data, word_index + 1));
      if (seen_event_busy && word_index != 2) fail("busy event with records");
      seen_events++;
      if (seen_event_busy) seen_busy++;
      else begin
        free_q.push_back(cycle);
        free_frame_q.push_back(0);
      end
      word_index = 0;
    end else begin
      word_index++;
    end
  endtask

  // Every slot read is answered in the next cycle, record write or not
  bit read_open = 0;
  int rate_gaps = 0;
  int read_held_cycles = 0;
  int reads_checked = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_open <= 0;
    end else begin
      if (read_open) reads_checked++;
      if (read_open && !drsp_valid) begin
        read_held_cycles++;
        fail("slot read not answered in the next cycle");
      end
      if (!read_open && drsp_valid) fail("slot answer without a read");
      read_open <= drd_valid;
    end
  end

  // Descriptors taken and header-0 words owed for them, seen at the ports
  longint headers_owed = 0;
  bit port_in_event = 0;
  bit due_reg = 0;

  // With ready high, a word leaves in every cycle after one in which a
  // descriptor waited, a header was owed or an event was open. The modes
  // that check this build no busy run, whose later events may leave a cycle
  // without a word.
  task automatic check_due_word();
    if (check_due && due_reg && data_ready) begin
      due_checks++;
      if (!data_valid) fail("m_data_valid low while a word is due");
    end
    if (desc_valid && desc_ready) headers_owed += desc_count;
    if (pkt_valid && pkt_ready) headers_owed += 1;
    due_reg = desc_valid || pkt_valid || headers_owed > 0 || port_in_event;
  endtask

  // The packer chooses at the first offer of each trailer, or after it at
  // the first cycle in which a descriptor waits. A waiting packet goes first
  // unless the unit before was a packet and an event or frame waits.
  task automatic check_take();
    bit ev_waiting, pk_waiting, ev_taken, pk_taken, want_packet;
    if (data_valid && data_last && !trailer_offered) boundary_open = 1;
    trailer_offered = data_valid && data_last && !data_ready;
    ev_taken = desc_valid && desc_ready;
    pk_taken = pkt_valid && pkt_ready;
    if (!check_priority) return;
    if (ev_taken && desc_count != 1) runs_in_take_check++;
    ev_waiting = ev_wait_q.size() > 0 && ev_wait_q[0] <= cycle;
    pk_waiting = pk_wait_q.size() > 0 && pk_wait_q[0] <= cycle;
    if (pk_wait_q.size() > 0 && pk_wait_q[0] < cycle && !pk_taken) packet_waits++;
    if (ev_taken && pk_taken) fail("an event or frame and a packet taken in one cycle");
    if (boundary_open && (ev_waiting || pk_waiting)) begin
      want_packet = pk_waiting && (!ev_waiting || !last_packet);
      take_checks++;
      if (ev_waiting && pk_waiting) begin
        if (want_packet) both_waiting_packet++;
        else both_waiting_event++;
      end
      if (want_packet && !pk_taken)
        fail($sformatf("packet not taken: waiting since %0d, event waiting %b, packet before %b",
                       pk_wait_q[0], ev_waiting, last_packet));
      else if (!want_packet && !ev_taken)
        fail($sformatf("event or frame not taken: waiting since %0d, packet waiting %b%s",
                       ev_wait_q[0], pk_waiting, pk_taken ? ", packet taken" : ""));
    end else if (ev_taken || pk_taken) begin
      fail($sformatf("%s taken %s", pk_taken ? "packet" : "event or frame",
                     boundary_open ? "before it waits" : "inside a unit"));
    end
    // Descriptor fields at the take, ahead of the words they make
    if (pk_taken && pkt_expect_q.size() > 0) begin
      l1a_item it;
      it = pkt_expect_q[0];
      it.pkt_buf = pkt_buf;
      checks++;
      if (bufs_in_flight.exists(pkt_buf))
        fail($sformatf("R3 %0d given buffer %0d, still held by another packet", it.l1id, pkt_buf));
      bufs_in_flight[pkt_buf] = 1;
      if (pkt_num !== it.l1id[23:0] || pkt_mask !== it.mask || pkt_bcid !== it.pkt_bcid ||
          pkt_flags !== it.pkt_flags || pkt_count !== it.pkt_count)
        fail($sformatf(
             "R3 %0d descriptor num %h mask %h bcid %h flags %b count %0d, expected %h %h %h %b %0d",
             it.l1id, pkt_num, pkt_mask, pkt_bcid, pkt_flags, pkt_count, it.l1id[23:0], it.mask,
             it.pkt_bcid, it.pkt_flags, it.pkt_count));
    end

    // Follow the design's own takes so that one fault is reported once
    if (ev_taken || pk_taken) begin
      if (pk_taken && !last_packet && pk_wait_q.size() > 0 && ev_waiting) packet_after_event++;
      if (ev_taken && last_packet && pk_waiting) event_after_packet++;
      boundary_open = 0;
      last_packet = pk_taken;
      take_kind_q.push_back(pk_taken);
      if (ev_taken && ev_wait_q.size() > 0) void'(ev_wait_q.pop_front());
      if (pk_taken && pk_wait_q.size() > 0) void'(pk_wait_q.pop_front());
    end
  endtask

  // The packer returns each packet's buffer at its trailer transfer or in the
  // cycle after it, so that the buffer counts again two cycles after it
  always @(posedge clk) begin
    if (rst_n && check_priority) begin
      while (pfree_due_q.size() > 0 && pfree_due_q[0] < cycle - 1) begin
        fail($sformatf("buffer %0d of the packet sent at %0d not returned", pfree_buf_q[0],
                       pfree_due_q[0]));
        void'(pfree_due_q.pop_front());
        void'(pfree_buf_q.pop_front());
      end
      if (pfree_valid) begin
        pfree_checks++;
        if (pfree_due_q.size() == 0) begin
          fail($sformatf("buffer %0d returned with no packet trailer", pfree_buf));
        end else begin
          if (pfree_buf !== pfree_buf_q[0])
            fail($sformatf("buffer %0d returned, packet held %0d", pfree_buf, pfree_buf_q[0]));
          void'(pfree_due_q.pop_front());
          void'(pfree_buf_q.pop_front());
        end
        if (bufs_in_flight.exists(pfree_buf)) bufs_in_flight.delete(pfree_buf);
      end
    end
  end

  // Coverage probes only, never an expected value
  always @(posedge clk) if (rst_n && u_derand.demote) demotions++;
  always @(posedge clk) if (rst_n && u_derand.u_refused.join_named) refused_joins++;
  always @(posedge clk) if (rst_n && u_derand.run_done) refused_runs_left++;
  always @(posedge clk) if (rst_n && drd_valid && rec_valid && rec_ready) reads_met++;

  // Slot reads inside a run of record writes in consecutive cycles
  always @(posedge clk) begin
    if (!rst_n || !u_derand.rec_write) begin
      write_run <= 0;
    end else begin
      write_run <= write_run + 1;
      if (write_run + 1 > write_run_max) write_run_max <= write_run + 1;
      if (write_run >= 2 && drd_valid) reads_in_write_run++;
    end
  end

  // Matcher: window records in L1A order with valid/ready
  task automatic drive_matcher();
    l1a_item it;
    if (rec_valid && rec_ready) begin
      it = match_q[0];
      send_index++;
      if (send_index == it.win_len) begin
        void'(match_q.pop_front());
        send_index = 0;
        admitted_held--;
        // Enqueue cycles: the next one for events and frames, the count lag
        // after the record for packets; each waits two cycles later
        if (it.r3 && !it.dropped) pk_wait_q.push_back(cycle + R3_LAG + 2);
        if (!it.r3 && !it.dropped) ev_wait_q.push_back(cycle + 3);
      end
      rec_valid <= 1'b0;
      gap_left = $urandom_range(3) == 0 ? $urandom_range(1, 4) : 0;
      if (rec_gap_max != 0) gap_left = $urandom_range(rec_gap_max);
      if (back_to_back) gap_left = 0;
    end else if (rec_valid) begin
      return;
    end
    if (gap_left > 0) begin
      gap_left--;
      return;
    end
    if (match_q.size() == 0) return;
    it = match_q[0];
    if (cycle < it.start) return;
    rec_valid   <= 1'b1;
    rec_data    <= it.rec[send_index];
    rec_flags   <= it.flags[send_index];
    rec_last    <= send_index == it.win_len - 1;
    rec_bcid    <= it.bcid;
    rec_bcid_na <= it.frame ? 1'($urandom) : it.bcid_na;
  endtask

  // L1A release at (r,3), where the phase input reads 2
  task automatic drive_l1a();
    l1a_item it;
    l1a_valid <= 1'b0;
    // The L1ID bus carries junk between releases
    l1a_l1id  <= 24'($urandom);
    if (!zero_hist[2]) return;
    if (!traffic_on && !force_l1a) return;
    if (!l1a_on) return;
    if (!force_l1a && held_bursts) begin
      if (!planned(xing_hist[2], 1) || released >= n_l1a) return;
    end else if (!force_l1a) begin
      xing_to_next--;
      if (xing_to_next > 0) return;
      if (released >= n_l1a) return;
    end
    force_l1a = 0;
    xing_to_next = $urandom_range(gap_min, gap_max);
    // Sparser L1As once the limit is reached, so freed slots stay free longer
    if (hover_limit && cycle >= stall_to) xing_to_next = $urandom_range(2, 4);
    if (poisson) begin
      // 1 MHz mean rate, 40 crossings, at least 2 crossings apart
      real u;
      u = ($urandom_range(1, 1000000)) / 1000000.0;
      xing_to_next = $rtoi(-40.0 * $ln(u)) + 1;
      if (xing_to_next < 2) xing_to_next = 2;
    end
    it = new();
    it.l1id = next_l1id;
    it.post_jump = ecr_jump && released >= 205;
    it.win_len = $urandom_range(win_min, win_max);
    it.win_pre = $urandom_range(it.win_len - 1);
    for (int p = 0; p < 5; p++) begin
      it.rec[p]   = '0;
      it.flags[p] = '0;
    end
    for (int p = 0; p < it.win_len; p++) make_record(it.rec[p], it.flags[p]);
    it.bcid = it.rec[it.win_pre][R_BCID+:12];
    it.bcid_na = it.flags[it.win_pre][F_NODATA];
    it.start = cycle + $urandom_range(1, 24);
    if (held_bursts) it.start = cycle + 1;
    it.xing = xing_hist[2];
    it.queued = cycle + 2;
    admit(it, 1);
    undecided_q.push_back(it);
    l1a_pushed_now = 1;
    released++;
    if (cycle - last_frame_cycle == 2) frame_then_l1a++;
    l1a_valid <= 1'b1;
    l1a_l1id  <= it.l1id[23:0];
    // Event counter, with the ECR of the jump test after L1ID 1004
    if (ecr_jump && next_l1id == 1004) next_l1id = 0;
    else if (run_lost_test && released >= 140 && released < 180)
      next_l1id = (next_l1id + 2) & L1ID_MASK;
    else next_l1id = (next_l1id + 1) & L1ID_MASK;
  endtask

  // Stream request at (r,1), where the phase input reads 0
  longint last_frame_cycle = -100;
  int frames_released = 0;
  int n_frames;

  task automatic drive_stream();
    l1a_item it;
    str_valid <= 1'b0;
    str_num   <= 24'($urandom);
    if (held_bursts) begin
      if (!zero_hist[0] || !planned(xing_hist[0], 0) || frames_released >= n_frames) return;
    end else begin
      if (!zero_hist[0] || !traffic_on || stream_every == 0) return;
      xing_to_frame--;
      if (xing_to_frame > 0 || frames_released >= n_frames) return;
    end
    it = new();
    it.frame = 1;
    it.l1id = next_frame;
    // Frames end early now and then, as after a BCR at a wrong count
    it.win_len = ($urandom_range(7) == 0) ? $urandom_range(1, 3) : 4;
    if (held_bursts) it.win_len = 1;
    xing_to_frame = (stream_every == 4) ? it.win_len : stream_every;
    for (int p = 0; p < 5; p++) begin
      it.rec[p]   = '0;
      it.flags[p] = '0;
    end
    for (int p = 0; p < it.win_len; p++) make_record(it.rec[p], it.flags[p]);
    it.bcid = 12'($urandom_range(890) * 4);
    it.bcid_na = 0;
    it.start = cycle + $urandom_range(1, 24);
    if (held_bursts) it.start = cycle + 1;
    it.xing = xing_hist[0];
    it.queued = cycle + 2;
    admit(it, 0);
    undecided_q.push_back(it);
    frames_released++;
    last_frame_cycle = cycle;
    str_valid <= 1'b1;
    str_num   <= it.l1id[23:0];
    next_frame = (next_frame + 1) & L1ID_MASK;
  endtask

  // R3 at (r,3) beside the L1A of its crossing and behind it, with the
  // number the timing unit would give
  int unsigned next_r3_num;
  int xing_to_r3 = 1;

  task automatic drive_r3();
    l1a_item it;
    r3_valid <= 1'b0;
    r3_num   <= 24'($urandom);
    r3_mask  <= 4'($urandom);
    r3_floss <= 1'($urandom);
    if (held_bursts) begin
      if (!zero_hist[2] || !planned(xing_hist[2], 2) || r3_released >= n_r3) return;
    end else begin
      if (!zero_hist[2] || !traffic_on || r3_gap_max == 0) return;
      xing_to_r3--;
      if (xing_to_r3 > 0 || r3_released >= n_r3) return;
      xing_to_r3 = $urandom_range(r3_gap_min, r3_gap_max);
    end
    it = new();
    it.r3 = 1;
    it.l1id = next_r3_num;
    it.win_len = 1;
    it.win_pre = 0;
    it.mask = 4'($urandom_range(1, 15));
    it.floss = $urandom_range(99) < pct_floss;
    for (int p = 0; p < 5; p++) begin
      it.rec[p]   = '0;
      it.flags[p] = '0;
    end
    make_record(it.rec[0], it.flags[0]);
    it.bcid = it.rec[0][R_BCID+:12];
    it.bcid_na = it.flags[0][F_NODATA] || it.flags[0][F_DBE];
    it.start = cycle + $urandom_range(1, 24);
    if (held_bursts) it.start = cycle + 1;
    it.xing = xing_hist[2];
    it.queued = cycle + 2;
    it.pair = l1a_pushed_now;
    admit(it, 2);
    undecided_q.push_back(it);
    r3_released++;
    r3_valid <= 1'b1;
    r3_num   <= it.l1id[23:0];
    r3_mask  <= it.mask;
    r3_floss <= it.floss;
    next_r3_num = (next_r3_num + 1) & L1ID_MASK;
  endtask

  // STREAM_SLOTS, held or changed now and then
  task automatic drive_slots();
    if (slots_vary && $urandom_range(999) == 0) stream_slots <= 5'($urandom_range(17));
    if (r3_vary && $urandom_range(799) == 0) begin
      r3_buffers <= 5'($urandom_range(1, 16));
      buffer_changes++;
    end
  endtask

  task automatic drive_ready();
    bit r;
    bit at_trailer;
    at_trailer = cur != null && !cur.busy && word_index == cur.words.size() - 1;
    if (edge_ready && at_trailer && in_use == SLOTS && released < n_l1a) begin
      // Transfer the trailer one, two or three cycles before the decision
      if (edge_offset == 0) edge_offset = $urandom_range(1, 3);
      r = undecided_q.size() != 0 && !undecided_q[0].frame && phase == 4'(7 - edge_offset);
      if (r) edge_offset = 0;
    end else if (cycle >= stall_from && cycle < stall_to) r = 0;
    else if (hover_limit && released < n_l1a) r = waiting_requests >= 112;
    else if (ready_alternate) r = cycle[0];
    else r = $urandom_range(99) < ready_pct;
    data_ready <= r;
  endtask

  // ---------------------------------------------------------------------------
  // Register reads
  // ---------------------------------------------------------------------------
  task automatic watch_register();
    if (reg_rd) begin
      reg_busy_at_request = busy;
      reg_rd <= 1'b0;
    end
    if (!reg_busy) begin
      if (reg_ack) fail("register ack with no read");
      return;
    end
    if (reg_ack) begin
      reg_busy = 0;
      reg_checks++;
      if (!reg_expect_ack) begin
        fail($sformatf("%s answered", reg_name));
      end else begin
        logic [15:0] want;
        want = reg_expected;
        if (reg_check_busy_bit) want[1] = reg_busy_at_request;
        if ((reg_rdata & reg_mask) !== (want & reg_mask))
          fail($sformatf("%s read %h expected %h mask %h", reg_name, reg_rdata, want, reg_mask));
      end
    end else if (cycle - reg_started > 64) begin
      reg_busy = 0;
      reg_checks++;
      if (reg_expect_ack) fail($sformatf("%s not answered", reg_name));
    end
  endtask

  // Issue a read in the next cycle; the answer is checked by watch_register
  task automatic start_read(input string name, input logic [15:0] address, input bit expect_ack,
                            input logic [15:0] expected, input logic [15:0] mask,
                            input bit check_busy_bit);
    reg_name = name;
    reg_addr <= address;
    reg_rd   <= 1'b1;
    reg_busy = 1;
    reg_started = cycle;
    reg_expect_ack = expect_ack;
    reg_expected = expected;
    reg_mask = mask;
    reg_check_busy_bit = check_busy_bit;
  endtask

  task automatic read_and_wait(input string name, input logic [15:0] address, input bit expect_ack,
                               input logic [15:0] expected, input logic [15:0] mask,
                               input bit check_busy_bit);
    @(posedge clk);
    while (!rst_n || reg_busy) @(posedge clk);
    start_read(name, address, expect_ack, expected, mask, check_busy_bit);
    @(posedge clk);
    while (reg_busy) @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Settings per mode
  // ---------------------------------------------------------------------------
  task automatic configure();
    if (!$value$plusargs("MODE=%s", mode)) mode = "random";
    n_l1a = 400;
    gap_min = 1;
    gap_max = 6;
    win_min = 1;
    win_max = 5;
    ready_pct = 70;
    ready_alternate = 0;
    stall_from = 0;
    stall_to = 0;
    pct_nodata = 8;
    pct_dbe = 5;
    pct_sbe = 10;
    pct_ovf = 5;
    density = 0;
    poisson = 0;
    edge_ready = 0;
    check_rate = 0;
    resets_wanted = 0;
    l1id_start = 24'hFFFFF0;
    ecr_jump = 0;
    run_lost_test = 0;
    threshold = 5'd2;
    stream_every = 0;
    n_frames = 0;
    l1a_on = 1;
    slots_vary = 0;
    stream_slots_set = 8;
    frame_start = 0;
    check_due = 0;
    hover_limit = 0;
    back_to_back = 0;
    rec_gap_max = 0;
    r3_gap_min = 0;
    r3_gap_max = 0;
    n_r3 = 0;
    r3_buffers_set = 8;
    r3_vary = 0;
    pct_floss = 10;
    r3_num_start = 24'hFFFF80;
    check_priority = 0;
    held_bursts = 0;
    case (mode)
      "random": ;
      "win1": begin
        win_min = 1;
        win_max = 1;
        ready_alternate = 1;
        check_rate = 1;
      end
      "win5": begin
        win_min = 5;
        win_max = 5;
        ready_pct = 100;
        check_rate = 1;
        gap_min = 2;
        gap_max = 4;
        n_l1a = 300;
      end
      "dense": begin
        density = 1;
        win_min = 5;
        win_max = 5;
        ready_alternate = 1;
        check_rate = 1;
        gap_min = 2;
        gap_max = 2;
        n_l1a = 200;
      end
      "busy": begin
        gap_min = 1;
        gap_max = 2;
        ready_pct = 8;
        n_l1a = 300;
        threshold = 5'($urandom_range(16));
      end
      "stall", "ecr": begin
        gap_min = 2;
        gap_max = 2;
        n_l1a = 300;
        stall_from = 0;
        stall_to = 6200;
        ready_alternate = 1;
        pct_nodata = 0;
        l1id_start = (mode == "ecr") ? 800 : 24'hFFFF00;
        ecr_jump = mode == "ecr";
      end
      "occupancy": begin
        density = 2;
        poisson = 1;
        win_min = 3;
        win_max = 3;
        ready_alternate = 1;
        pct_nodata = 0;
        pct_dbe = 0;
        pct_sbe = 0;
        pct_ovf = 0;
        n_l1a = 600;
      end
      "edge": begin
        gap_min = 1;
        gap_max = 1;
        ready_pct = 50;
        edge_ready = 1;
        n_l1a = 1200;
      end
      "runlost": begin
        gap_min = 1;
        gap_max = 1;
        n_l1a = 320;
        stall_to = 2200;
        ready_pct = 100;
        run_lost_test = 1;
      end
      "writerun": begin
        // As readfirst, with every record offered back to back, so reads
        // meet runs of record writes in consecutive cycles
        gap_min = 1;
        gap_max = 1;
        win_min = 5;
        win_max = 5;
        ready_pct = 100;
        pct_nodata = 100;
        check_rate = 1;
        back_to_back = 1;
        n_l1a = 600;
      end
      "readfirst": begin
        // Crossing-only records, so the packer reads in most cycles while
        // records of the next L1As arrive
        gap_min = 1;
        gap_max = 1;
        win_min = 5;
        win_max = 5;
        ready_pct = 100;
        pct_nodata = 100;
        check_rate = 1;
        n_l1a = 600;
      end
      "reset": begin
        n_l1a = 500;
        resets_wanted = 3;
      end
      "threshold": begin
        gap_min = 1;
        gap_max = 3;
        ready_pct = 15;
        n_l1a = 300;
      end
      "stream": begin
        // Streaming alone at 2% occupancy, frame numbers across the wrap
        l1a_on = 0;
        n_l1a = 0;
        stream_every = 4;
        n_frames = 600;
        density = 2;
        ready_pct = 60;
        slots_vary = 1;
        frame_start = 24'hFFFFE0;
        pct_nodata = 2;
        pct_dbe = 2;
        pct_sbe = 5;
        pct_ovf = 2;
      end
      "stream_l1a": begin
        stream_every = 4;
        n_frames = 300;
        n_l1a = 400;
        gap_min = 1;
        gap_max = 4;
        ready_pct = 70;
      end
      "stream_lost_slots": begin
        stream_every = 4;
        n_frames = 300;
        n_l1a = 150;
        gap_min = 4;
        gap_max = 12;
        ready_pct = 25;
        density = 2;
        stream_slots_set = 2;
      end
      "stream_lost_limit": begin
        // The output stalls until more than 112 requests wait, then drains
        // events only while the limit holds, so slots come free meanwhile
        stream_every = 4;
        n_frames = 400;
        n_l1a = 600;
        gap_min = 1;
        gap_max = 1;
        stream_slots_set = 16;
        stall_to = 2500;
        hover_limit = 1;
        ready_pct = 100;
        pct_nodata = 0;
      end
      "stream_ready_high": begin
        stream_every = 4;
        n_frames = 400;
        n_l1a = 300;
        gap_min = 1;
        gap_max = 6;
        ready_pct = 100;
        check_rate = 1;
        check_due = 1;
        density = 2;
        stream_slots_set = 16;
      end
      "stream_reset": begin
        stream_every = 4;
        n_frames = 500;
        n_l1a = 400;
        gap_min = 1;
        gap_max = 5;
        ready_pct = 40;
        stream_slots_set = 4;
        resets_wanted = 3;
      end
      "r3_alone": begin
        l1a_on = 0;
        n_l1a = 0;
        r3_gap_min = 1;
        r3_gap_max = 4;
        n_r3 = 600;
        ready_pct = 70;
        check_priority = 1;
        check_rate = 1;
      end
      "r3_mixed": begin
        // R3s beside L1As and frames, the three kinds often in one crossing
        stream_every = 4;
        n_frames = 300;
        n_l1a = 300;
        gap_min = 1;
        gap_max = 4;
        r3_gap_min = 1;
        r3_gap_max = 3;
        n_r3 = 400;
        ready_pct = 80;
        check_priority = 1;
      end
      "cut": begin
        // L1As in every crossing, frames and R3s beside them, and a crossing
        // cut short every 5 to 12 crossings
        stream_every = 4;
        n_frames = 400;
        n_l1a = 1500;
        gap_min = 1;
        gap_max = 1;
        win_min = 1;
        win_max = 1;
        r3_gap_min = 2;
        r3_gap_max = 5;
        n_r3 = 400;
        ready_pct = 100;
        density = 2;
        stream_slots_set = 16;
        cut_every_min = 5;
        cut_every_max = 12;
      end
      "held_due": begin
        // Bursts of one-cycle crossings that hold L1As, R3s and stream
        // requests behind decisions falling in their own phase cycle, with
        // every record offered as soon as it may be taken
        held_bursts = 1;
        n_frames = 1500;
        n_l1a = 1500;
        n_r3 = 300;
        win_min = 1;
        win_max = 1;
        back_to_back = 1;
        ready_pct = 100;
        density = 2;
        stream_slots_set = 16;
        r3_buffers_set = 16;
      end
      "refuse": begin
        // Requests of every kind in every crossing at WIN_LEN 5, dense cuts
        // and a matcher that offers records no faster than the reads that
        // the cuts leave, so that requests are refused
        stream_every = 4;
        n_frames = 300;
        n_l1a = 1200;
        gap_min = 1;
        gap_max = 1;
        win_min = 5;
        win_max = 5;
        r3_gap_min = 1;
        r3_gap_max = 1;
        n_r3 = 1200;
        ready_pct = 100;
        density = 2;
        stream_slots_set = 16;
        r3_buffers_set = 16;
        cut_every_min = 3;
        cut_every_max = 12;
      end
      "r3_ready_high": begin
        stream_every = 4;
        n_frames = 300;
        n_l1a = 250;
        gap_min = 1;
        gap_max = 6;
        r3_gap_min = 1;
        r3_gap_max = 4;
        n_r3 = 400;
        density = 2;
        ready_pct = 100;
        stream_slots_set = 16;
        check_rate = 1;
        check_due = 1;
        check_priority = 1;
      end
      "r3_lost": begin
        // An R3 in every crossing against a link taking every other word
        n_l1a = 200;
        gap_min = 2;
        gap_max = 8;
        r3_gap_min = 1;
        r3_gap_max = 1;
        n_r3 = 500;
        ready_alternate = 1;
        pct_floss = 20;
        check_priority = 1;
      end
      "r3_buffers1": begin
        n_l1a = 200;
        gap_min = 2;
        gap_max = 6;
        r3_gap_min = 1;
        r3_gap_max = 3;
        n_r3 = 400;
        r3_buffers_set = 1;
        ready_pct = 60;
        check_priority = 1;
      end
      "r3_buffers16": begin
        n_l1a = 200;
        gap_min = 2;
        gap_max = 6;
        r3_gap_min = 1;
        r3_gap_max = 1;
        n_r3 = 500;
        r3_buffers_set = 16;
        ready_pct = 50;
        check_priority = 1;
      end
      "r3_change": begin
        stream_every = 4;
        n_frames = 300;
        n_l1a = 150;
        gap_min = 4;
        gap_max = 10;
        r3_gap_min = 1;
        r3_gap_max = 2;
        n_r3 = 600;
        r3_vary = 1;
        ready_pct = 75;
        check_priority = 1;
      end
      "r3_records": begin
        // No-data, double-error and truncated records of T
        n_l1a = 200;
        r3_gap_min = 1;
        r3_gap_max = 3;
        n_r3 = 500;
        pct_nodata = 20;
        pct_dbe = 20;
        pct_sbe = 20;
        pct_ovf = 20;
        ready_pct = 70;
        check_priority = 1;
      end
      "r3_reset": begin
        // Resets with packets in flight and R3s waiting for buffers
        stream_every = 4;
        n_frames = 400;
        n_l1a = 400;
        gap_min = 1;
        gap_max = 5;
        r3_gap_min = 1;
        r3_gap_max = 2;
        n_r3 = 600;
        r3_buffers_set = 4;
        ready_pct = 50;
        resets_wanted = 3;
        check_priority = 1;
      end
      "r3_backpressure": begin
        // The link stops, then takes about two words in five
        stream_every = 4;
        n_frames = 300;
        n_l1a = 150;
        gap_min = 4;
        gap_max = 10;
        r3_gap_min = 1;
        r3_gap_max = 3;
        n_r3 = 400;
        stall_from = 2000;
        stall_to = 3500;
        ready_pct = 40;
        check_priority = 1;
      end
      default: begin
        $error("TEST FAILED tb_derand: unknown mode %s", mode);
        $fatal(1);
      end
    endcase
    // Poisson gaps average 41 crossings, so those runs get twice the mean
    watchdog_cycles = (poisson ? 82 : 40) * n_l1a * 10 + 80 * n_frames * stream_every +
        stall_to + 400 * n_r3 + 20000;
    next_l1id = l1id_start;
    next_r3_num = r3_num_start;
    r3_buffers = 5'(r3_buffers_set);
    next_frame = frame_start;
    stream_slots = 5'(stream_slots_set);
    force_l1a = 0;
  endtask

  // ---------------------------------------------------------------------------
  // Watchdog
  // ---------------------------------------------------------------------------
  initial begin
    #1;
    wait (watchdog_cycles > 0);
    while (cycle < watchdog_cycles) @(posedge clk);
    $error(
        "TEST FAILED tb_derand %s: watchdog at cycle %0d, released %0d, %0d records and %0d events left",
        mode, cycle, released, match_q.size(), expect_q.size());
    $fatal(1);
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  function automatic bit drained();
    if (run_lost_test)
      return released >= n_l1a && match_q.size() == 0 && seen_events == released && !data_valid &&
          undecided_q.size() == 0;
    return released >= n_l1a && frames_released >= n_frames && r3_released >= n_r3 &&
        match_q.size() == 0 && expect_q.size() == 0 && pkt_expect_q.size() == 0 && cur == null &&
        undecided_q.size() == 0 && !data_valid;
  endfunction

  initial begin
    configure();
    $display("TEST STARTED tb_derand mode=%s N_BOARDS=%0d", mode, N_BOARDS);
    flush_model();
    for (int i = 0; i < 3; i++) thr_hist[i] = threshold;
    reset_cycles_left = 4;
    repeat (6) @(posedge clk);
    read_and_wait("unowned 0x0227", 16'h0227, 0, 16'h0, 16'h0, 0);
    read_and_wait("R3_LOST_CNT after reset", A_R3_LOST_CNT, 1, 16'h0, 16'hFFFF, 0);
    read_and_wait("STREAM_LOST_CNT after reset", A_LOST_CNT, 1, 16'h0, 16'hFFFF, 0);

    traffic_on = 1;
    fork
      begin
        // Resets in the middle of events, each followed by a read in the first
        // cycle after reset and an L1A in the first crossing
        while (resets_done < resets_wanted) begin
          repeat ($urandom_range(1500, 4000)) @(posedge clk);
          while ((cur == null || word_index < 2) && released < n_l1a) @(posedge clk);
          reset_request = 1;
          @(posedge clk);
          while (!rst_n || reg_busy) @(posedge clk);
        end
      end
      begin
        if (mode == "busy") begin
          // All slots in use: status and a clear of the busy count
          while (busy_model_count < 20) @(posedge clk);
          while (phase == 4'd7 || phase == 4'd8 || reg_busy) @(posedge clk);
          clear <= 1'b1;
          busy_model_count = 0;
          @(posedge clk);
          clear <= 1'b0;
          while (busy_model_count < 5) @(posedge clk);
        end
        if (mode == "stream_lost_slots") begin
          // Clear in the cycle of a frame decision, lost or not
          while (lost_model < 20) @(posedge clk);
          while (phase != 4'd0 || cycle != last_frame_cycle + 1 || reg_busy) @(posedge clk);
          clear <= 1'b1;
          @(posedge clk);
          clear <= 1'b0;
          clears_at_decision++;
        end
        if (mode == "r3_lost") begin
          // Clear in the cycle of an R3 decision while R3s are being lost
          while (r3_lost_model < 20) @(posedge clk);
          while (phase != 4'd7 || reg_busy || undecided_q.size() == 0 ||
                 !(undecided_q[0].r3 || (undecided_q.size() > 1 && undecided_q[1].r3)))
            @(posedge clk);
          clear <= 1'b1;
          @(posedge clk);
          clear <= 1'b0;
          clears_at_r3++;
        end
        if (mode == "threshold") begin
          for (int t = 0; t <= 16; t += 4) begin
            threshold <= 5'(t);
            repeat (700) @(posedge clk);
          end
          threshold <= 5'd16;
          repeat (700) @(posedge clk);
          threshold <= 5'd0;
        end
      end
    join

    while (!drained()) @(posedge clk);
    repeat (20) @(posedge clk);

    // Final status
    if (run_lost_test) begin
      read_and_wait("BUSY_EVENT_CNT", A_BUSY_CNT, 1, 16'(seen_busy), 16'hFFFF, 0);
      read_and_wait("READOUT_STATUS RUN_LOST", A_STATUS, 1, 16'h1001, 16'h1F03, 1);
      @(posedge clk);
      clear <= 1'b1;
      @(posedge clk);
      clear <= 1'b0;
      read_and_wait("BUSY_EVENT_CNT cleared", A_BUSY_CNT, 1, 16'h0, 16'hFFFF, 0);
    end else begin
      read_and_wait("BUSY_EVENT_CNT", A_BUSY_CNT, 1, 16'(busy_model_count), 16'hFFFF, 0);
    end
    read_and_wait("STREAM_LOST_CNT", A_LOST_CNT, 1, 16'(lost_model), 16'hFFFF, 0);
    read_and_wait("R3_LOST_CNT", A_R3_LOST_CNT, 1, 16'(r3_lost_model), 16'hFFFF, 0);
    read_and_wait("READOUT_STATUS idle", A_STATUS, 1,
                  {12'h100, r3_lost_flag, stream_lost_flag, 2'b00}, 16'h1F0F, 1);
    if (stream_every != 0 || n_r3 != 0) begin
      @(posedge clk);
      clear <= 1'b1;
      @(posedge clk);
      clear <= 1'b0;
      read_and_wait("STREAM_LOST_CNT cleared", A_LOST_CNT, 1, 16'h0, 16'hFFFF, 0);
      read_and_wait("R3_LOST_CNT cleared", A_R3_LOST_CNT, 1, 16'h0, 16'hFFFF, 0);
      read_and_wait("READOUT_STATUS cleared", A_STATUS, 1, 16'h1000, 16'h1F0F, 1);
    end

    summary();
    $finish;
  end

  task automatic summary();
    bit enough;
    string why;
    enough = 1;
    why = "";
    if (checks < 1000) begin
      enough = 0;
      why = {why, " few words"};
    end
    if (reg_checks < 5) begin
      enough = 0;
      why = {why, " few register reads"};
    end
    if (busy_checks < 1000 && !run_lost_test) begin
      enough = 0;
      why = {why, " few busy checks"};
    end
    if (mode == "random" && (records_trunc == 0 || records_dbe == 0 || records_nodata == 0 ||
                             records_suppressed == 0 || records_ovf == 0)) begin
      enough = 0;
      why = {why, " record kinds missing"};
    end
    if ((mode == "busy" || mode == "stall" || mode == "ecr") && events_busy == 0) begin
      enough = 0;
      why = {why, " no busy events"};
    end
    if ((mode == "stall" || mode == "ecr") && continuations == 0) begin
      enough = 0;
      why = {why, " no busy runs"};
    end
    if (mode == "ecr" && ecr_checks < 3) begin
      enough = 0;
      why = {why, " ECR jump not seen"};
    end
    if (check_rate && rate_checks < 1000) begin
      enough = 0;
      why = {why, " few rate checks"};
    end
    if (mode == "occupancy" && events_busy != 0) begin
      enough = 0;
      why = {why, " busy events at 2% occupancy"};
    end
    if (mode == "edge" && (near_free[1] < 10 || near_free[2] < 10)) begin
      enough = 0;
      why = {why, " few decisions next to a release"};
    end
    if (run_lost_test && (seen_events != n_l1a || demotions == 0)) begin
      enough = 0;
      why = {
        why, $sformatf(" %0d events for %0d L1As, %0d demotions", seen_events, n_l1a, demotions)
      };
    end
    if (mode == "readfirst" && (intake_checks < 1000 || reads_met < 100)) begin
      enough = 0;
      why = {why, $sformatf(" %0d intake checks, %0d reads met by a record", intake_checks, reads_met)};
    end
    if (stream_every != 0 && frames_sent < ((mode.substr(0, 10) == "stream_lost" || mode == "r3_backpressure") ? 20 : 50)) begin
      enough = 0;
      why = {why, $sformatf(" %0d frames sent", frames_sent)};
    end
    $display("tb_derand %s: cuts at phase 1/2/3/later=%0d/%0d/%0d/%0d overdue decisions=%0d", mode,
             cuts_by_len[1], cuts_by_len[2], cuts_by_len[3],
             cuts_by_len[4] + cuts_by_len[5] + cuts_by_len[6] + cuts_by_len[7] + cuts_by_len[8] +
             cuts_by_len[9], overdue_decisions);
    if (mode == "cut" && (cuts_by_len[1] < 20 || cuts_by_len[2] < 20 || cuts_by_len[3] < 20 ||
                          overdue_decisions < 200)) begin
      enough = 0;
      why = {why, $sformatf(" few cuts (%0d %0d %0d) or overdue decisions (%0d)", cuts_by_len[1],
                            cuts_by_len[2], cuts_by_len[3], overdue_decisions)};
    end
    $display("tb_derand %s: refused frames/L1As/R3s=%0d/%0d/%0d, records held by refusals=%0d",
             mode, refused_by_kind[0], refused_by_kind[1], refused_by_kind[2], intake_holds);
    $display("tb_derand %s: refused runs left=%0d, refused L1As joining a run=%0d", mode,
             refused_runs_left, refused_joins);
    if (mode == "refuse" && (refused_by_kind[0] < 5 || refused_by_kind[1] < 20 ||
                             refused_by_kind[2] < 20 || refused_joins < 3)) begin
      enough = 0;
      why = {why, " too few refused requests of some kind, or too few joining a run"};
    end
    if (mode != "refuse" && refused_by_kind[0] + refused_by_kind[1] + refused_by_kind[2] != 0) begin
      enough = 0;
      why = {why, " requests refused"};
    end
    if (held_bursts)
      $display("tb_derand %s: bursts=%0d held L1As/with R3/behind stream=%0d/%0d/%0d frames=%0d",
               mode, bursts_planned, held_l1as, held_l1a_pairs, held_behind_stream, held_frames);
    if (held_bursts && (held_l1as < 50 || held_l1a_pairs < 30 || held_frames < 40 ||
                        frames_sent < 200 || packets_sent < 50)) begin
      enough = 0;
      why = {why, " few requests held at their phase, frames or packets"};
    end
    if (mode == "stream_l1a" && frame_then_l1a < 20) begin
      enough = 0;
      why = {why, " few frames and L1As in one crossing"};
    end
    if (mode == "stream_lost_slots" &&
        (lost_by_share < 10 || frames_flagged < 5 || clears_at_decision == 0)) begin
      enough = 0;
      why = {why, " few frames lost to STREAM_SLOTS or flagged"};
    end
    if (mode == "stream_lost_limit" && (lost_by_limit < 5 || continuations == 0 ||
                                        limit_edge_taken == 0 || limit_edge_lost == 0)) begin
      enough = 0;
      why = {why, $sformatf(" %0d frames lost to the request limit", lost_by_limit)};
    end
    if (mode == "stream_ready_high" && (due_checks < 1000 || lost_model != 0)) begin
      enough = 0;
      why = {why, " few due-word checks or frames lost"};
    end
    if (mode == "writerun" && (write_run_max < 5 || reads_in_write_run < 200)) begin
      enough = 0;
      why = {why, $sformatf(" longest write run %0d, %0d reads in a run", write_run_max,
                            reads_in_write_run)};
    end
    if (mode == "readfirst" && reads_checked < 1000) begin
      enough = 0;
      why = {why, " few slot reads"};
    end
    if (n_r3 != 0 && (packets_sent < 50 || (check_priority && take_checks < 100))) begin
      enough = 0;
      why = {why, $sformatf(" %0d packets, %0d take checks", packets_sent, take_checks)};
    end
    if (check_priority && runs_in_take_check != 0) begin
      enough = 0;
      why = {why, " busy runs, outside the take model"};
    end
    if (mode == "r3_mixed" && (both_waiting_packet < 5 || both_waiting_event < 5)) begin
      enough = 0;
      why = {why, " few choices with both kinds waiting"};
    end
    if (mode == "r3_lost" && (r3_lost_by_buffers < 20 || packets_lost_flag < 5 ||
                              packets_floss_flag < 5 || clears_at_r3 == 0)) begin
      enough = 0;
      why = {why, " few R3s lost or flagged"};
    end
    if (mode == "r3_buffers1" && (buffers_at_one < 100 || r3_lost_by_buffers == 0)) begin
      enough = 0;
      why = {why, " few decisions at one buffer"};
    end
    if (mode == "r3_buffers16" && buffers_at_sixteen < 100) begin
      enough = 0;
      why = {why, " few decisions at sixteen buffers"};
    end
    if (mode == "r3_change" && buffer_changes < 3) begin
      enough = 0;
      why = {why, " few R3_BUFFERS changes"};
    end
    if (mode == "r3_records" && (packets_nodata < 5 || packets_dbe < 5 || packets_trunc < 5)) begin
      enough = 0;
      why = {why, " record kinds missing from packets"};
    end
    if ((mode == "reset" || mode == "stream_reset" || mode == "r3_reset") &&
        resets_done < resets_wanted) begin
      enough = 0;
      why = {why, " resets missing"};
    end
    $display("tb_derand %s: words=%0d slotted=%0d busy=%0d runs_continued=%0d trunc=%0d dbe=%0d",
             mode, checks, events_slotted, events_busy, continuations, records_trunc, records_dbe);
    $display("tb_derand %s: nodata=%0d suppressed=%0d ovf=%0d busy_checks=%0d rate_checks=%0d",
             mode, records_nodata, records_suppressed, records_ovf, busy_checks, rate_checks);
    $display("tb_derand %s: register_checks=%0d resets=%0d ecr_checks=%0d demotions=%0d", mode,
             reg_checks, resets_done, ecr_checks, demotions);
    $display("tb_derand %s: intake_checks=%0d reads_met=%0d read_held_cycles=%0d gaps=%0d", mode,
             intake_checks, reads_met, read_held_cycles, rate_gaps);
    $display("tb_derand %s: longest write run=%0d reads_in_write_run=%0d", mode, write_run_max,
             reads_in_write_run);
    $display("tb_derand %s: full-slot decisions 1/2/3 cycles after a release: %0d/%0d/%0d", mode,
             near_free[1], near_free[2], near_free[3]);
    $display("tb_derand %s: frames=%0d flagged=%0d lost share/slots/limit=%0d/%0d/%0d count=%0d",
             mode, frames_sent, frames_flagged, lost_by_share, lost_by_slots, lost_by_limit,
             lost_model);
    $display("tb_derand %s: frame_then_l1a=%0d waiting_peak=%0d due_checks=%0d reads=%0d", mode,
             frame_then_l1a, waiting_peak, due_checks, reads_checked);
    $display("tb_derand %s: frames decided with 111/112 requests waiting and a slot free: %0d/%0d",
             mode, limit_edge_taken, limit_edge_lost);
    $display("tb_derand %s: r3=%0d packets=%0d lost=%0d flagged lost/floss=%0d/%0d", mode,
             r3_released, packets_sent, r3_lost_by_buffers, packets_lost_flag, packets_floss_flag);
    $display("tb_derand %s: packets nodata/dbe/trunc=%0d/%0d/%0d take_checks=%0d returns=%0d",
             mode, packets_nodata, packets_dbe, packets_trunc, take_checks, pfree_checks);
    $display("tb_derand %s: both waiting, packet/event chosen=%0d/%0d, decisions at 1/16 buffers=%0d/%0d, changes=%0d",
             mode, both_waiting_packet, both_waiting_event, buffers_at_one, buffers_at_sixteen,
             buffer_changes);
    if (errors == 0 && enough) begin
      $display("TEST PASSED tb_derand %s", mode);
    end else begin
      $error("TEST FAILED tb_derand %s: errors=%0d%s", mode, errors, why);
    end
  endtask

endmodule

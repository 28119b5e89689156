// =============================================================================
// tb_match.sv : L1A windows and frames through the level-1 buffer
// =============================================================================
`include "ctc_defs.vh"

module tb_match #(
    parameter N_BOARDS      = 4,
    parameter REC_LAG       = 4,
    parameter REC_PHASE     = 5,
    parameter CROSSINGS     = 3000,
    parameter L1A_GAP       = 1,
    parameter L1A_PERCENT   = 60,
    parameter WIN_LEN       = 0,
    parameter WIN_PRE       = -1,
    parameter LATENCY       = 0,
    parameter READY_PERCENT = 90,
    parameter STALL_PER_K   = 0,
    parameter STALL_MAX     = 60,
    parameter ERR_PERCENT   = 4,
    parameter DERAND        = 0,
    parameter STREAM        = 0,
    parameter SHORT_PERCENT = 0,
    parameter FRAME_OFFSET  = 0,
    parameter SHORT_RESETS  = 0,
    parameter R3_PERCENT    = 0,
    parameter R3_LATENCY    = 0,
    parameter TAKE          = 0,
    parameter JOINT_PERCENT = 0
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam N_CH = 16 * N_BOARDS;
  localparam REC_W = `CTC_REC_W(N_CH);
  localparam CODE_W = `CTC_ECC_CODE_W;
  localparam DEPTH = `CTC_L1_DEPTH;
  localparam XING_W = `CTC_XING_W;
  localparam BCID_LSB = `CTC_REC_BCID_LSB(N_CH);
  localparam TB_W = `CTC_TB_COUNT_W;
  localparam PHASES = `CTC_PHASES;
  localparam L1A_PHASE = 3;
  localparam STR_PHASE = L1A_PHASE - 2;
  localparam FRAME_XINGS = `CTC_FRAME_XINGS;
  localparam STREAM_LAG = `CTC_STREAM_LAG;
  localparam READ_LATENCY = 3;
  localparam WATCHDOG_CYCLES = 3 * CROSSINGS * PHASES + 20000 + SHORT_RESETS * 12 * 1500;

  // ---------------------------------------------------------------------------
  // Devices under test
  // ---------------------------------------------------------------------------
  logic                   clk = 1'b0;
  logic                   rst_n;
  logic                   rec_valid;
  logic [     XING_W-1:0] rec_xing;
  logic [      REC_W-1:0] rec_data;
  logic                   l1a_valid;
  logic [     XING_W-1:0] l1a_trig;
  logic [     XING_W-1:0] l1a_first;
  logic [            2:0] l1a_len;
  logic                   str_valid;
  logic [     XING_W-1:0] str_first;
  logic [            2:0] str_len;
  logic [`CTC_BCID_W-1:0] str_bcid;
  logic                   r3_valid;
  logic [     XING_W-1:0] r3_trig;
  logic                   rd_valid;
  logic                   rd_ready;
  logic [     XING_W-1:0] rd_xing;
  logic                   rsp_valid;
  logic [      REC_W-1:0] rsp_rec;
  logic [            2:0] rsp_flags;
  logic                   out_valid;
  wire                    out_ready;
  logic                   free_ready;
  logic                   take_ready;
  wire                    derand_ready;
  logic [      REC_W-1:0] out_rec;
  logic [            2:0] out_flags;
  logic                   out_last;
  logic [`CTC_BCID_W-1:0] out_bcid;
  logic                   out_bcid_na;
  logic                   tb_valid;
  logic [     XING_W-1:0] tb_trig;
  logic [15*N_BOARDS-1:0] tb_counts;
  logic                   reg_ack;
  logic [`CTC_REG_DW-1:0] reg_rdata;

  always #5 clk = ~clk;

  ctc_l1buf #(
      .N_BOARDS(N_BOARDS)
  ) u_l1buf (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_rec_valid(rec_valid),
      .s_rec_xing (rec_xing),
      .s_rec      (rec_data),
      .s_rd_valid (rd_valid),
      .s_rd_ready (rd_ready),
      .s_rd_xing  (rd_xing),
      .m_rd_valid (rsp_valid),
      .m_rd_rec   (rsp_rec),
      .m_rd_flags (rsp_flags),
      .i_clear    (1'b0),
      .i_reg_rd   (1'b0),
      .i_reg_addr (16'h0000),
      .o_reg_ack  (reg_ack),
      .o_reg_rdata(reg_rdata)
  );

  wire [2:0] admit;

  ctc_match #(
      .N_BOARDS(N_BOARDS)
  ) u_match (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_l1a_valid  (l1a_valid),
      .s_l1a_trig   (l1a_trig),
      .s_l1a_first  (l1a_first),
      .s_l1a_len    (l1a_len),
      .s_str_valid  (str_valid),
      .s_str_first  (str_first),
      .s_str_len    (str_len),
      .s_str_bcid   (str_bcid),
      .s_r3_valid   (r3_valid),
      .s_r3_trig    (r3_trig),
      .i_admit      (admit),
      .m_rd_valid   (rd_valid),
      .m_rd_ready   (rd_ready),
      .m_rd_xing    (rd_xing),
      .s_rd_valid   (rsp_valid),
      .s_rd_rec     (rsp_rec),
      .s_rd_flags   (rsp_flags),
      .m_rec_valid  (out_valid),
      .m_rec_ready  (out_ready),
      .m_rec        (out_rec),
      .m_rec_flags  (out_flags),
      .m_rec_last   (out_last),
      .m_rec_bcid   (out_bcid),
      .m_rec_bcid_na(out_bcid_na),
      .m_tb_valid   (tb_valid),
      .m_tb_trig    (tb_trig),
      .m_tb_counts  (tb_counts)
  );

  // ---------------------------------------------------------------------------
  // Derandomizer and packer as the record consumer
  // ---------------------------------------------------------------------------
  // The packer reads whenever it can, with the stream always ready. The
  // derandomizer's phase input reads 2 in the cycle of an L1A.
  localparam DERAND_PHASE_SHIFT = PHASES - 2;

  wire                      desc_valid;
  wire                      desc_ready;
  wire [   `CTC_L1ID_W-1:0] desc_l1id;
  wire [   `CTC_BCID_W-1:0] desc_bcid;
  wire [    `CTC_EVF_W-1:0] desc_flags;
  wire [               2:0] desc_len;
  wire [`CTC_SLOT_ID_W-1:0] desc_slot;
  wire [  `CTC_WIN_MAX-1:0] desc_keep;
  wire [  `CTC_WIN_MAX-1:0] desc_xing_only;
  wire [`CTC_RUN_CNT_W-1:0] desc_count;
  wire                      desc_frame;
  wire                      drd_valid;
  wire [`CTC_SLOT_ID_W-1:0] drd_slot;
  wire [               2:0] drd_pos;
  wire                      drsp_valid;
  wire [         REC_W-1:0] drsp_rec;
  wire [               2:0] drsp_flags;
  wire                      free_valid;
  wire [`CTC_SLOT_ID_W-1:0] free_slot;
  wire                      start_valid;
  wire                      pkt_valid;
  wire                      pkt_ready;
  wire [ `CTC_R3_NUM_W-1:0] pkt_num;
  wire [`CTC_R3_MASK_W-1:0] pkt_mask;
  wire [   `CTC_BCID_W-1:0] pkt_bcid;
  wire [    `CTC_PKF_W-1:0] pkt_flags;
  wire [  `CTC_COUNT_W-1:0] pkt_count;
  wire [ `CTC_R3_BUF_W-1:0] pkt_buf;
  wire                      drd_buf;
  wire                      pfree_valid;
  wire [ `CTC_R3_BUF_W-1:0] pfree_buf;
  wire                      derand_busy;
  wire                      derand_ack;
  wire [   `CTC_REG_DW-1:0] derand_rdata;
  wire [   `CTC_WORD_W-1:0] data;
  wire                      data_valid;
  wire                      data_last;
  logic [`CTC_PHASE_W-1:0]  derand_phase;
  int                       n_words = 0;
  int                       n_trailers = 0;

  wire [               2:0] derand_admit;

  assign out_ready = DERAND ? derand_ready : TAKE ? take_ready : free_ready;
  assign admit     = DERAND ? derand_admit : 3'b111;

  always @(*) derand_phase = `CTC_PHASE_W'((phase + DERAND_PHASE_SHIFT) % PHASES);

  generate
    if (DERAND) begin : g_derand
      ctc_derand #(
          .N_BOARDS(N_BOARDS)
      ) u_derand (
          .clk             (clk),
          .rst_n           (rst_n),
          .i_phase         (derand_phase),
          .s_l1a_valid     (l1a_valid),
          .s_l1a_l1id      (`CTC_L1ID_W'(n_l1a)),
          .s_str_valid     (str_valid),
          .s_str_num       (`CTC_FRAME_NUM_W'(n_str)),
          .s_r3_valid      (r3_valid),
          .s_r3_num        (`CTC_R3_NUM_W'(n_r3)),
          .s_r3_mask       (`CTC_R3_MASK_W'(1)),
          .s_r3_floss      (1'b0),
          .o_admit         (derand_admit),
          .s_rec_valid     (out_valid),
          .s_rec_ready     (derand_ready),
          .s_rec           (out_rec),
          .s_rec_flags     (out_flags),
          .s_rec_last      (out_last),
          .s_rec_bcid      (out_bcid),
          .s_rec_bcid_na   (out_bcid_na),
          .i_busy_threshold(`CTC_BUSY_THR_W'(2)),
          .i_stream_slots  (`CTC_STREAM_SLOTS_W'(8)),
          .i_r3_buffers    (`CTC_R3_BUFFERS_W'(8)),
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
          .o_busy          (derand_busy),
          .i_clear         (1'b0),
          .i_reg_rd        (1'b0),
          .i_reg_addr      (16'h0000),
          .o_reg_ack       (derand_ack),
          .o_reg_rdata     (derand_rdata)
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
          .m_start_valid   (start_valid),
          .m_pfree_valid   (pfree_valid),
          .m_pfree_buf     (pfree_buf),
          .m_data          (data),
          .m_data_valid    (data_valid),
          .m_data_last     (data_last),
          .m_data_ready    (1'b1)
      );

      always @(posedge clk) begin
        if (rst_n && data_valid) begin
          n_words++;
          if (data_last) n_trailers++;
        end
      end
    end else begin : g_free
      assign derand_ready = 1'b0;
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Bookkeeping
  // ---------------------------------------------------------------------------
  int cycle = 0;
  int errors = 0;
  int checks = 0;
  int n_l1a = 0;
  int n_events = 0;
  int n_records = 0;
  int n_tb = 0;
  int n_nodata = 0;
  int n_sbe = 0;
  int n_dbe = 0;
  int n_na = 0;
  int n_first_crossing = 0;
  int n_stall_cycles = 0;
  int n_abandoned_events = 0;
  int n_abandoned_tb = 0;
  int n_full_count = 0;
  int worst_event_cycles = 0;
  int n_str = 0;
  int n_frames = 0;
  int n_short_frames = 0;
  int n_frame_wrap = 0;
  int n_abandoned_frames = 0;
  int n_mixed_crossings = 0;
  int n_resets = 0;
  int n_r3 = 0;
  int n_r3_done = 0;
  int n_r3_with_l1a = 0;
  int n_r3_na = 0;
  int n_abandoned_r3 = 0;
  int n_joint = 0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(string text);
    errors++;
    if (errors < 20) $error("%0d: %s", cycle, text);
  endtask

  // ---------------------------------------------------------------------------
  // Record store
  // ---------------------------------------------------------------------------
  // Crossings are counted from the first crossing after the last reset, so a
  // negative crossing is one the buffer never held since reset.
  logic [REC_W-1:0] store    [int];
  int               store_err[int];

  function automatic logic [REC_W-1:0] random_record();
    logic [REC_W-1:0] value = '0;
    int               density;
    for (int i = 0; i < REC_W; i += 32) value = (value << 32) | REC_W'($urandom);
    density = $urandom_range(9);
    for (int c = 0; c < N_CH; c++) begin
      case (density)
        0:       value[c] = 1'b0;
        1:       value[c] = 1'b1;
        2, 3:    value[c] = ($urandom_range(49) == 0);
        default: value[c] = $urandom_range(1);
      endcase
    end
    return value;
  endfunction

  // ---------------------------------------------------------------------------
  // Time base and record stream
  // ---------------------------------------------------------------------------
  int phase = 0;
  int crossing = 0;
  bit running = 1'b0;
  int start_phase = 0;

  typedef struct {
    int due;
    int xing;
  } flip_t;
  flip_t flips_due[$];

  always @(posedge clk) begin
    rec_valid <= 1'b0;
    if (!rst_n) begin
      phase    <= start_phase;
      crossing <= 0;
    end else if (running) begin
      phase <= (phase == PHASES - 1) ? 0 : phase + 1;
      if (phase == PHASES - 1) crossing <= crossing + 1;
      if (phase == REC_PHASE && crossing >= REC_LAG) begin
        int x;
        x = crossing - REC_LAG;
        store[x] = random_record();
        store_err[x] = 0;
        rec_valid <= 1'b1;
        rec_xing  <= XING_W'(x);
        rec_data  <= store[x];
        if ($urandom_range(99) < ERR_PERCENT) flips_due.push_back('{cycle + 6, x});
      end
    end
  end

  // Errors go into a record right after it is written, before any L1A can
  // read it, so the expected flags are known when the L1A arrives
  always @(negedge clk) begin
    if (flips_due.size() != 0 && flips_due[0].due <= cycle) begin
      flip_t f;
      int    slot;
      int    word;
      int    first;
      int    second;
      f = flips_due.pop_front();
      if (rst_n && store.exists(f.xing)) begin
        slot  = f.xing % DEPTH;
        word  = $urandom_range(`CTC_L1_WORDS(N_CH) - 1);
        first = $urandom_range(CODE_W - 1);
        do second = $urandom_range(CODE_W - 1); while (second == first);
        flip_storage(slot, word * CODE_W + first);
        store_err[f.xing] = 1;
        if ($urandom_range(1) == 1) begin
          flip_storage(slot, word * CODE_W + second);
          store_err[f.xing] = 2;
        end
      end
    end
  end

  function automatic void flip_storage(int slot, int bit_index);
    u_l1buf.u_ram.g_array.memory[slot][bit_index] = ~u_l1buf.u_ram.g_array.memory[slot][bit_index];
  endfunction

  // ---------------------------------------------------------------------------
  // Reference model of one L1A
  // ---------------------------------------------------------------------------
  typedef struct {
    logic [REC_W-1:0]       rec;
    logic [2:0]             flags;
    bit                     last;
    logic [`CTC_BCID_W-1:0] bcid;
    bit                     bcid_na;
    bit                     frame;
    bit                     r3;
    int                     l1a_cycle;
  } out_t;

  typedef struct {
    logic [XING_W-1:0]      trig;
    logic [15*N_BOARDS-1:0] counts;
  } tb_t;

  out_t out_expected[$];
  tb_t  tb_expected [$];

  function automatic void model_record(int xing, output logic [REC_W-1:0] rec,
                                       output logic [2:0] flags);
    rec   = '0;
    flags = '0;
    if (xing < 0 || !store.exists(xing)) begin
      flags[`CTC_REC_FLAG_NODATA] = 1'b1;
    end else if (store_err[xing] == 2) begin
      flags[`CTC_REC_FLAG_DBE] = 1'b1;
    end else begin
      rec = store[xing];
      flags[`CTC_REC_FLAG_SBE] = (store_err[xing] == 1);
    end
  endfunction

  function automatic void model_l1a(int trig, int pre, int len);
    logic [REC_W-1:0] rec;
    logic [      2:0] flags;
    logic [REC_W-1:0] trig_rec;
    logic [      2:0] trig_flags;
    tb_t              update;
    model_record(trig, trig_rec, trig_flags);
    for (int i = 0; i < len; i++) begin
      out_t o;
      model_record(trig - pre + i, rec, flags);
      o.rec       = rec;
      o.flags     = flags;
      o.last      = (i == len - 1);
      o.bcid      = o.last ? trig_rec[BCID_LSB+:`CTC_BCID_W] : '0;
      o.bcid_na   = o.last && (trig_flags[`CTC_REC_FLAG_NODATA] || trig_flags[`CTC_REC_FLAG_DBE]);
      o.frame     = 1'b0;
      o.r3        = 1'b0;
      o.l1a_cycle = cycle;
      out_expected.push_back(o);
    end
    update.trig   = XING_W'(trig);
    update.counts = '0;
    for (int k = 0; k < 3; k++) begin
      model_record(trig - 1 + k, rec, flags);
      for (int b = 0; b < N_BOARDS; b++) begin
        update.counts[(3*b+k)*TB_W+:TB_W] = TB_W'($countones(rec[16*b+:16]));
      end
    end
    tb_expected.push_back(update);
  endfunction

  // A frame is one window of its own length, with the BCID of its request
  // and no three-bunch update
  function automatic void model_frame(int first, int len, logic [`CTC_BCID_W-1:0] bcid);
    logic [REC_W-1:0] rec;
    logic [      2:0] flags;
    for (int i = 0; i < len; i++) begin
      out_t o;
      model_record(first + i, rec, flags);
      o.rec       = rec;
      o.flags     = flags;
      o.last      = (i == len - 1);
      o.bcid      = o.last ? bcid : '0;
      o.bcid_na   = 1'b0;
      o.frame     = 1'b1;
      o.r3        = 1'b0;
      o.l1a_cycle = cycle;
      out_expected.push_back(o);
    end
  endfunction

  // A regional request is the single record T, BCID as for an L1A's T
  function automatic void model_r3(int trig);
    out_t o;
    model_record(trig, o.rec, o.flags);
    o.last      = 1'b1;
    o.bcid      = o.rec[BCID_LSB+:`CTC_BCID_W];
    o.bcid_na   = o.flags[`CTC_REC_FLAG_NODATA] || o.flags[`CTC_REC_FLAG_DBE];
    o.frame     = 1'b0;
    o.r3        = 1'b1;
    o.l1a_cycle = cycle;
    out_expected.push_back(o);
  endfunction

  // ---------------------------------------------------------------------------
  // L1A source
  // ---------------------------------------------------------------------------
  int last_l1a_crossing = -1000;
  int joint_crossing = -1;
  bit l1a_enable = 1'b0;
  bit r3_enable = 1'b0;
  bit l1a_valid_next = 1'b0;
  bit force_first = 1'b0;
  bit first_driven = 1'b0;

  function automatic int pick_len();
    return (WIN_LEN != 0) ? WIN_LEN : $urandom_range(1, `CTC_WIN_MAX);
  endfunction

  // Stream requests, L1As and regional requests are drawn in one block, so
  // that the model sees the requests of one cycle in release order
  always @(posedge clk) begin
    l1a_valid <= 1'b0;
    str_valid <= 1'b0;
    r3_valid  <= 1'b0;
    l1a_valid_next = 1'b0;
    if (!rst_n) begin
      last_l1a_crossing <= -1000;
      joint_crossing = -1;
    end else if (running) begin
      if (str_enable && crossing == frame_first + frame_len - 1 + STREAM_LAG) begin
        if (phase == STR_PHASE && JOINT_PERCENT > 0 && $urandom_range(99) < JOINT_PERCENT)
          joint_crossing = crossing;
        if ((phase == STR_PHASE && joint_crossing != crossing) ||
            (phase == L1A_PHASE && joint_crossing == crossing)) begin
          send_stream();
          last_str_crossing <= crossing;
          if (joint_crossing == crossing) n_joint++;
        end
      end
      if (phase == L1A_PHASE && l1a_enable) begin
        if ((force_first && crossing == 0 && !first_driven) ||
            (crossing - last_l1a_crossing >= L1A_GAP && $urandom_range(
                99
            ) < L1A_PERCENT)) begin
          send_l1a(crossing);
          last_l1a_crossing <= crossing;
        end
      end
      if (phase == L1A_PHASE && r3_enable && $urandom_range(99) < R3_PERCENT) send_r3(crossing);
    end
  end

  task automatic send_r3(int at_crossing);
    int latency;
    int trig;
    latency = (R3_LATENCY != 0) ? R3_LATENCY : $urandom_range(`CTC_LAT_MIN, `CTC_LAT_MAX);
    trig = at_crossing - latency;
    r3_valid <= 1'b1;
    r3_trig  <= XING_W'(trig);
    model_r3(trig);
    n_r3++;
    if (l1a_valid_next) n_r3_with_l1a++;
  endtask

  // Values are driven with blocking assignments only from the reset task,
  // between clock edges
  task automatic send_l1a(int at_crossing);
    int len;
    int pre;
    int latency;
    int trig;
    len = pick_len();
    pre = (WIN_PRE >= 0) ? ((WIN_PRE < len) ? WIN_PRE : len - 1) : $urandom_range(len - 1);
    latency = (LATENCY != 0) ? LATENCY : $urandom_range(`CTC_LAT_MIN, `CTC_LAT_MAX);
    trig = at_crossing - latency;
    l1a_valid <= 1'b1;
    l1a_valid_next = 1'b1;
    l1a_trig  <= XING_W'(trig);
    l1a_first <= XING_W'(trig - pre);
    l1a_len   <= 3'(len);
    model_l1a(trig, pre, len);
    n_l1a++;
    if (at_crossing == 0) n_first_crossing++;
  endtask

  // ---------------------------------------------------------------------------
  // Stream request source
  // ---------------------------------------------------------------------------
  // Frames tile the crossings from FRAME_OFFSET on. A frame of FRAME_XINGS
  // crossings is cut short with SHORT_PERCENT, as a BCR at a wrong count
  // would, and is released STREAM_LAG crossings after its last crossing.
  int frame_first = FRAME_OFFSET;
  int frame_len = FRAME_XINGS;
  int last_str_crossing = -1000;
  bit str_enable = 1'b0;

  function automatic int pick_frame_len();
    return ($urandom_range(99) < SHORT_PERCENT) ? $urandom_range(1, FRAME_XINGS - 1) : FRAME_XINGS;
  endfunction

  task automatic send_stream();
    logic [`CTC_BCID_W-1:0] bcid;
    bcid = `CTC_BCID_W'($urandom_range(`CTC_BCID_LAST));
    str_valid <= 1'b1;
    str_first <= XING_W'(frame_first);
    str_len   <= 3'(frame_len);
    str_bcid  <= bcid;
    model_frame(frame_first, frame_len, bcid);
    n_str++;
    if (frame_len < FRAME_XINGS) n_short_frames++;
    if ((frame_first % (1 << XING_W)) + frame_len > (1 << XING_W)) n_frame_wrap++;
    frame_first = frame_first + frame_len;
    frame_len   = pick_frame_len();
  endtask

  always @(posedge clk) begin
    if (l1a_valid && last_str_crossing == crossing) n_mixed_crossings++;
  end

  // ---------------------------------------------------------------------------
  // Derandomizer side: backpressure
  // ---------------------------------------------------------------------------
  int stall_left = 0;

  always @(posedge clk) begin
    if (stall_left > 0) begin
      stall_left--;
      free_ready <= 1'b0;
      n_stall_cycles++;
    end else if (STALL_PER_K > 0 && $urandom_range(999) < STALL_PER_K) begin
      stall_left = $urandom_range(1, STALL_MAX);
      free_ready <= 1'b0;
    end else begin
      free_ready <= ($urandom_range(99) < READY_PERCENT);
    end
  end

  // ---------------------------------------------------------------------------
  // Derandomizer side: take rule
  // ---------------------------------------------------------------------------
  // With TAKE the records are taken as the derandomizer takes them: from the
  // cycle after the slot decision of their request, in release order. A
  // stream request is decided in the cycle after its arrival phase, an L1A
  // and the regional request behind it seven cycles after theirs, each only
  // once every request ahead of it is decided.
  localparam STR_DECIDE_PHASE = STR_PHASE + 2;
  localparam L1A_DECIDE_PHASE = (L1A_PHASE + 7) % PHASES;

  typedef enum {
    KIND_STREAM,
    KIND_L1A,
    KIND_R3
  } kind_t;

  kind_t undecided[$];
  int    decided = 0;

  assign take_ready = (decided > 0);

  always @(posedge clk) begin
    if (!rst_n) begin
      undecided.delete();
      decided = 0;
    end else begin
      bit l1a_decided;
      l1a_decided = 1'b0;
      if (out_valid && out_ready && out_last) decided--;
      while (undecided.size() != 0) begin
        if (undecided[0] == KIND_STREAM && phase == STR_DECIDE_PHASE && !l1a_decided) begin
          void'(undecided.pop_front());
          decided++;
          break;
        end else if (undecided[0] == KIND_L1A && phase == L1A_DECIDE_PHASE && !l1a_decided) begin
          void'(undecided.pop_front());
          decided++;
          l1a_decided = 1'b1;
        end else if (undecided[0] == KIND_R3 && phase == L1A_DECIDE_PHASE) begin
          void'(undecided.pop_front());
          decided++;
          break;
        end else begin
          break;
        end
      end
      if (str_valid) undecided.push_back(KIND_STREAM);
      if (l1a_valid) undecided.push_back(KIND_L1A);
      if (r3_valid) undecided.push_back(KIND_R3);
    end
  end

  // Largest queue occupancy and record wait seen
  int worst_queue = 0;
  int worst_wait = 0;
  int wait_now = 0;

  always @(posedge clk) begin
    if (!rst_n || !(out_valid && !out_ready)) begin
      wait_now = 0;
    end else begin
      wait_now++;
      if (wait_now > worst_wait) worst_wait = wait_now;
    end
    if (rst_n && u_match.queue_count_reg > worst_queue) worst_queue = u_match.queue_count_reg;
  end

  // The occupancy and wait bounds of the matcher hold with the derandomizer
  // taking the records, with the take rule above, or with a consumer that is
  // always ready. Requests of two crossings in one cycle move the decisions,
  // so the bounds are not checked then.
  initial begin
    // The records here are random words whose counts do not match their
    // maps, so the packer's hit walk is not checked
    if (DERAND) $assertoff(0, tb_match.g_derand.u_pack.u_ctc_pack_sva.a_hit_has_channel);
    if ((!DERAND && !TAKE && (READY_PERCENT < 100 || STALL_PER_K > 0)) || JOINT_PERCENT > 0) begin
      $assertoff(0, tb_match.u_match.u_ctc_match_sva.a_queue_occupancy);
      $assertoff(0, tb_match.u_match.u_ctc_match_sva.a_rec_wait);
    end
  end

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (out_expected[i]) begin
        if (out_expected[i].last && out_expected[i].frame) n_abandoned_frames++;
        else if (out_expected[i].last && out_expected[i].r3) n_abandoned_r3++;
        else if (out_expected[i].last) n_abandoned_events++;
      end
      n_abandoned_tb += tb_expected.size();
      out_expected.delete();
      tb_expected.delete();
    end else begin
      if (out_valid && out_ready) begin
        if (out_expected.size() == 0) begin
          fail("window record without an L1A");
        end else begin
          out_t o;
          o = out_expected.pop_front();
          checks++;
          n_records++;
          if (out_flags !== o.flags) fail($sformatf("flags %b expected %b", out_flags, o.flags));
          if (out_rec !== o.rec) fail("window record differs from the model");
          if (out_last !== o.last)
            fail($sformatf("last %b expected %b (%s)", out_last, o.last,
                           o.frame ? "frame" : o.r3 ? "R3" : "L1A"));
          if (out_bcid !== o.bcid || out_bcid_na !== o.bcid_na)
            fail($sformatf("BCID %h/%b expected %h/%b", out_bcid, out_bcid_na, o.bcid, o.bcid_na));
          if (o.flags[`CTC_REC_FLAG_NODATA]) n_nodata++;
          if (o.flags[`CTC_REC_FLAG_SBE]) n_sbe++;
          if (o.flags[`CTC_REC_FLAG_DBE]) n_dbe++;
          if (o.last && o.frame) n_frames++;
          if (o.r3) begin
            n_r3_done++;
            if (o.bcid_na) n_r3_na++;
          end
          if (o.last && !o.frame && !o.r3) begin
            n_events++;
            if (o.bcid_na) n_na++;
            if (cycle - o.l1a_cycle > worst_event_cycles) worst_event_cycles = cycle - o.l1a_cycle;
          end
        end
      end
      if (tb_valid) begin
        if (tb_expected.size() == 0) begin
          fail("three-bunch update without an L1A");
        end else begin
          tb_t t;
          t = tb_expected.pop_front();
          checks++;
          n_tb++;
          if (tb_trig !== t.trig) fail($sformatf("three-bunch T %h expected %h", tb_trig, t.trig));
          if (tb_counts !== t.counts) fail("three-bunch counts differ from the model");
          for (int b = 0; b < 3 * N_BOARDS; b++) begin
            if (t.counts[b*TB_W+:TB_W] == 5'd16) n_full_count++;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Buffer reads
  // ---------------------------------------------------------------------------
  // Every read accepted since reset is answered exactly READ_LATENCY cycles
  // later, and a read accepted before reset never is. Reads in flight at
  // reset are counted by the cycles from acceptance to the first reset edge
  // (1 to READ_LATENCY) and by reset length (1, 2, 3, longer).
  typedef struct {
    int due;
    bit first;
  } read_t;

  read_t reads_pending[$];
  bit    read_reset = 1'b1;
  bit    first_read_waiting = 1'b0;
  int    read_run_start = 0;
  int    last_accept_cycle = -1;
  int    n_first_on_time = 0;
  int    n_short_resets = 0;

  tb_read_reset_cover #(
      .NAME        ("tb_match"),
      .READ_LATENCY(READ_LATENCY),
      .MINIMUM     (SHORT_RESETS)
  ) u_read_cover (
      .clk        (clk),
      .rst_n      (rst_n),
      .read_accept(rd_valid && rd_ready)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      if (read_reset && rsp_valid) fail("buffer response in reset");
      reads_pending.delete();
      read_reset = 1'b1;
    end else begin
      if (read_reset) begin
        read_run_start = cycle;
        first_read_waiting = 1'b1;
      end

      if (rsp_valid && cycle - read_run_start < READ_LATENCY) begin
        fail($sformatf("buffer response %0d cycles after reset, for a read accepted before it",
                       cycle - read_run_start));
      end else if (rsp_valid) begin
        if (reads_pending.size() == 0) begin
          fail("buffer response without a read");
        end else begin
          read_t r;
          r = reads_pending.pop_front();
          checks++;
          if (r.due != cycle) fail($sformatf("buffer response due at %0d", r.due));
          else if (r.first) n_first_on_time++;
        end
      end else if (reads_pending.size() != 0 && reads_pending[0].due <= cycle) begin
        fail($sformatf("buffer response due at %0d missing", reads_pending[0].due));
        void'(reads_pending.pop_front());
      end

      if (rd_valid && rd_ready) begin
        reads_pending.push_back('{cycle + READ_LATENCY, first_read_waiting});
        first_read_waiting = 1'b0;
        last_accept_cycle = cycle;
      end
      read_reset = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  // With in_first_cycle the first L1A is presented during the last reset
  // cycle, so that the first clock edge out of reset takes it
  task automatic reset_for(int cycles, bit in_first_cycle);
    @(negedge clk);
    reset_now(cycles, in_first_cycle);
  endtask

  task automatic reset_now(int cycles, bit in_first_cycle);
    n_resets++;
    rst_n = 1'b0;
    running = 1'b0;
    frame_first = FRAME_OFFSET;
    frame_len = FRAME_XINGS;
    start_phase = in_first_cycle ? L1A_PHASE + 1 : 0;
    first_driven = in_first_cycle;
    flips_due.delete();
    store.delete();
    store_err.delete();
    repeat (cycles) @(negedge clk);
    if (in_first_cycle) send_l1a(0);
    rst_n   = 1'b1;
    running = 1'b1;
  endtask

  task automatic run_crossings(int count);
    repeat (count * PHASES) @(posedge clk);
  endtask

  // Reset starts offset cycles after the edge that accepted a read. The
  // first read after it must be answered on time, and the L1As and frames
  // after it must match the model.
  task automatic short_reset(int offset, int cycles);
    int answered;
    run_crossings($urandom_range(20, 60));
    do @(negedge clk); while (last_accept_cycle != cycle - 1);
    repeat (offset - 1) @(negedge clk);
    answered = n_first_on_time;
    n_short_resets++;
    reset_now(cycles, L1A_PERCENT > 0 && $urandom_range(1) == 1);
    run_crossings(4);
    checks++;
    if (n_first_on_time != answered + 1)
      fail($sformatf("first read after a %0d-cycle reset, %0d after a read, not answered on time",
                     cycles, offset));
  endtask

  task automatic drain();
    l1a_enable = 1'b0;
    str_enable = 1'b0;
    r3_enable  = 1'b0;
    repeat (400) @(posedge clk);
    if (out_expected.size() != 0 || tb_expected.size() != 0)
      fail($sformatf(
           "%0d records and %0d updates never came", out_expected.size(), tb_expected.size()));
  endtask

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $error("TEST FAILED tb_match: watchdog at cycle %0d", cycle);
    $fatal(1);
  end

  bit l1a_ok;
  bit stream_ok;
  bit r3_ok;

  initial begin
    $display("TEST STARTED tb_match gap=%0d len=%0d pre=%0d latency=%0d ready=%0d%% stream=%0d r3=%0d%% take=%0d joint=%0d%%",
             L1A_GAP, WIN_LEN, WIN_PRE, LATENCY, READY_PERCENT, STREAM, R3_PERCENT, TAKE,
             JOINT_PERCENT);
    rst_n = 1'b0;
    l1a_valid = 1'b0;
    rec_valid = 1'b0;
    free_ready = 1'b0;
    l1a_trig = '0;
    l1a_first = '0;
    l1a_len = '0;
    str_valid = 1'b0;
    str_first = '0;
    str_len = '0;
    str_bcid = '0;
    r3_valid = 1'b0;
    r3_trig = '0;
    rec_xing = '0;
    rec_data = '0;
    l1a_enable = (L1A_PERCENT > 0);
    force_first = (L1A_PERCENT > 0);
    str_enable = (STREAM != 0);
    r3_enable = (R3_PERCENT > 0);

    // L1A in the first crossing after reset, stale ring contents behind it
    reset_for(4, 1'b0);
    run_crossings(CROSSINGS);

    // Reset with L1As and reads in flight; this time the first cycle after
    // reset carries the L1A
    repeat ($urandom_range(PHASES - 1)) @(posedge clk);
    reset_for(3, L1A_PERCENT > 0);
    run_crossings(CROSSINGS);

    // Short resets against reads in flight
    for (int round = 0; round < SHORT_RESETS; round++) begin
      for (int length = 1; length <= 4; length++) begin
        for (int offset = 1; offset <= READ_LATENCY; offset++)
          short_reset(offset, (length == 4) ? $urandom_range(4, 12) : length);
      end
    end
    if (SHORT_RESETS > 0) run_crossings(600);
    drain();
    u_read_cover.print();

    l1a_ok = n_events == n_l1a - n_abandoned_events && n_tb == n_l1a - n_abandoned_tb &&
        n_tb > CROSSINGS / 10 && n_first_crossing == n_resets && n_nodata > 0 && n_na >= 2 &&
        n_full_count > 0;
    stream_ok = n_frames == n_str - n_abandoned_frames && n_frames > CROSSINGS / 3 &&
        (SHORT_PERCENT == 0 || n_short_frames > CROSSINGS / 100) &&
        (CROSSINGS <= (1 << XING_W) || n_frame_wrap >= 2) &&
        (L1A_PERCENT < 100 || n_mixed_crossings > CROSSINGS / 3) &&
        (JOINT_PERCENT == 0 || n_joint > CROSSINGS / 100);
    r3_ok = n_r3_done == n_r3 - n_abandoned_r3 && n_r3_done > CROSSINGS * R3_PERCENT / 200 &&
        n_r3_na > 0 && (L1A_PERCENT == 0 || n_r3_with_l1a > CROSSINGS * R3_PERCENT / 400);
    $display("tb_match: at most %0d requests queued, a record waiting at most %0d cycles",
             worst_queue, worst_wait);
    if (errors == 0 && (L1A_PERCENT > 0 ? l1a_ok : n_l1a == 0 && n_tb == 0) &&
        (STREAM ? stream_ok : n_str == 0) && (R3_PERCENT > 0 ? r3_ok : n_r3 == 0) &&
        n_sbe > 0 && n_dbe > 0 &&
        (!DERAND || n_trailers > CROSSINGS / 2) && u_read_cover.done() &&
        n_first_on_time >= n_short_resets) begin
      $display("TEST PASSED tb_match checks=%0d l1a=%0d events=%0d records=%0d worst=%0d cycles",
               checks, n_l1a, n_events, n_records, worst_event_cycles);
      if (STREAM)
        $display("tb_match: %0d frames, %0d short, %0d across the index wrap, %0d crossings with both",
                 n_frames, n_short_frames, n_frame_wrap, n_mixed_crossings);
      if (R3_PERCENT > 0)
        $display("tb_match: %0d regional requests, %0d beside an L1A, %0d without BCID",
                 n_r3_done, n_r3_with_l1a, n_r3_na);
      if (DERAND) $display("tb_match: %0d words and %0d trailers from the packer", n_words, n_trailers);
    end else begin
      $error(
          "TEST FAILED tb_match errors=%0d checks=%0d l1a=%0d events=%0d tb=%0d na=%0d sbe=%0d dbe=%0d full=%0d str=%0d frames=%0d short=%0d wrap=%0d mixed=%0d joint=%0d resets=%0d/%0d r3=%0d/%0d/%0d/%0d",
          errors, checks, n_l1a, n_events, n_tb, n_na, n_sbe, n_dbe, n_full_count, n_str, n_frames,
          n_short_frames, n_frame_wrap, n_mixed_crossings, n_joint, n_first_on_time,
          n_short_resets, n_r3, n_r3_done, n_r3_with_l1a, n_r3_na);
    end
    $finish;
  end

endmodule

// =============================================================================
// tb_l1buf.sv : random record and read test of ctc_l1buf
// =============================================================================
`include "ctc_defs.vh"

module tb_l1buf #(
    parameter N_BOARDS     = 4,
    parameter REC_LAG      = 4,
    parameter REC_PHASE    = 5,
    parameter TRAFFIC      = 30000,
    parameter FLIP_PER_K   = 20,
    parameter SHORT_RESETS = 0
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam N_CH = 16 * N_BOARDS;
  localparam REC_W = `CTC_REC_W(N_CH);
  localparam TAG_W = `CTC_L1_TAG_W;
  localparam PAD_LSB = REC_W + TAG_W;
  localparam WORDS = `CTC_L1_WORDS(N_CH);
  localparam CODE_W = `CTC_ECC_CODE_W;
  localparam STORED_W = WORDS * CODE_W;
  localparam DEPTH = `CTC_L1_DEPTH;
  localparam XING_W = `CTC_XING_W;
  localparam ADDR_W = `CTC_L1_ADDR_W;
  localparam READ_LATENCY = 3;
  localparam WRITE_DELAY = 2;
  localparam CNT_MAX = 65535;
  localparam WATCHDOG_CYCLES = 4 * TRAFFIC + 140000 + SHORT_RESETS * 12 * 2000;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic                   clk = 1'b0;
  logic                   rst_n;
  logic                   rec_valid;
  logic [     XING_W-1:0] rec_xing;
  logic [      REC_W-1:0] rec_data;
  logic                   rd_valid;
  logic                   rd_ready;
  logic [     XING_W-1:0] rd_xing;
  logic                   rsp_valid;
  logic [      REC_W-1:0] rsp_rec;
  logic [            2:0] rsp_flags;
  logic                   clear;
  logic                   reg_rd;
  logic [`CTC_REG_AW-1:0] reg_addr;
  logic                   reg_ack;
  logic [`CTC_REG_DW-1:0] reg_rdata;

  always #5 clk = ~clk;

  ctc_l1buf #(
      .N_BOARDS(N_BOARDS)
  ) dut (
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
      .i_clear    (clear),
      .i_reg_rd   (reg_rd),
      .i_reg_addr (reg_addr),
      .o_reg_ack  (reg_ack),
      .o_reg_rdata(reg_rdata)
  );

  // ---------------------------------------------------------------------------
  // Bookkeeping
  // ---------------------------------------------------------------------------
  int cycle = 0;
  int errors = 0;
  int checks = 0;
  int n_reads = 0;
  int n_nodata = 0;
  int n_sbe = 0;
  int n_dbe = 0;
  int n_reg = 0;
  int n_flips = 0;
  int n_ready_checks = 0;
  int n_first_cycle = 0;
  int n_stale = 0;
  int n_tag_checks = 0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(string text);
    errors++;
    if (errors < 20) $error("%0d: %s", cycle, text);
  endtask

  // ---------------------------------------------------------------------------
  // Ring model
  // ---------------------------------------------------------------------------
  // Each slot keeps its record, the crossing it was written for and the
  // number of flips injected per word since it was last written. The set of
  // crossings written since reset is tracked as the spec counts it: the
  // newest and how many, up to the ring. A slot whose tag was miscorrected
  // by three flips is marked.
  logic [ REC_W-1:0] slot_rec            [DEPTH];
  logic [XING_W-1:0] slot_xing           [DEPTH];
  bit                slot_tag_alias      [DEPTH];
  int                slot_flips          [DEPTH] [WORDS];
  int                slot_first_flip     [DEPTH] [WORDS];
  int                model_fill = 0;
  logic [XING_W-1:0] model_last = '0;
  int                model_sbe_count = 0;
  int                model_dbe_count = 0;
  int                model_stale_count = 0;

  typedef struct {
    int                due;
    logic [XING_W-1:0] xing;
    logic [REC_W-1:0]  rec;
  } write_t;

  typedef struct {
    int               due;
    logic [REC_W-1:0] rec;
    logic [2:0]       flags;
    bit               check_data;
    int               sbe_words;
    int               dbe_words;
    bit               stale;
    bit               first;
  } response_t;

  write_t    writes_pending[$];
  response_t responses[$];

  function automatic bit in_ring(logic [XING_W-1:0] xing);
    logic [XING_W-1:0] age = model_last - xing;
    return int'(age) < model_fill;
  endfunction

  function automatic response_t expect_read(logic [XING_W-1:0] xing);
    response_t r;
    int slot = int'(xing) % DEPTH;
    r.due = cycle + READ_LATENCY;
    r.rec = '0;
    r.flags = '0;
    r.check_data = 1'b1;
    r.sbe_words = 0;
    r.dbe_words = 0;
    r.stale = 1'b0;
    r.first = 1'b0;
    if (!in_ring(xing)) begin
      logic [XING_W-1:0] age = model_last - xing;
      // Overwritten once the ring is full, else never written since reset
      r.flags[`CTC_REC_FLAG_NODATA] = 1'b1;
      r.stale = (model_fill == DEPTH) && !age[XING_W-1];
      return r;
    end
    for (int w = 0; w < WORDS; w++) begin
      if (slot_flips[slot][w] == 1) r.sbe_words++;
      if (slot_flips[slot][w] == 2 || (slot_flips[slot][w] == 3 && !slot_tag_alias[slot]))
        r.dbe_words++;
    end
    if (r.dbe_words == 0 && (slot_tag_alias[slot] ||
        slot_xing[slot][XING_W-1:ADDR_W] != xing[XING_W-1:ADDR_W])) begin
      // The entry holds another crossing
      r.flags[`CTC_REC_FLAG_NODATA] = 1'b1;
      r.sbe_words = 0;
      r.stale = 1'b1;
      return r;
    end
    r.flags[`CTC_REC_FLAG_SBE] = (r.sbe_words != 0);
    r.flags[`CTC_REC_FLAG_DBE] = (r.dbe_words != 0);
    r.rec = (r.dbe_words != 0) ? '0 : slot_rec[slot];
    return r;
  endfunction

  // ---------------------------------------------------------------------------
  // Bit flips in the storage array
  // ---------------------------------------------------------------------------
`ifdef CTC_ASAP7_MACROS
  localparam MACRO_W = 256;
  localparam MACRO_DEPTH = 256;
  localparam MACRO_COLUMNS = (STORED_W + MACRO_W - 1) / MACRO_W;
  localparam MACRO_ROWS = DEPTH / MACRO_DEPTH;

  int   flip_row;
  int   flip_column;
  int   flip_word;
  int   flip_bit;
  event flip_event;

  for (genvar r = 0; r < MACRO_ROWS; r++) begin : g_flip_row
    for (genvar c = 0; c < MACRO_COLUMNS; c++) begin : g_flip_column
      always @(flip_event) begin
        if (flip_row == r && flip_column == c) begin
          dut.u_ram.g_macro.g_row[r].g_column[c].u_macro.memory[flip_word][flip_bit] =
              ~dut.u_ram.g_macro.g_row[r].g_column[c].u_macro.memory[flip_word][flip_bit];
        end
      end
    end
  end
`endif

  task automatic flip_storage(int slot, int bit_index);
`ifdef CTC_ASAP7_MACROS
    flip_row = slot / MACRO_DEPTH;
    flip_word = slot % MACRO_DEPTH;
    flip_column = bit_index / MACRO_W;
    flip_bit = bit_index % MACRO_W;
    ->flip_event;
    #0;
`else
    dut.u_ram.g_array.memory[slot][bit_index] = ~dut.u_ram.g_array.memory[slot][bit_index];
`endif
  endtask


  // One or two flips in one word of a slot, kept within the correctable or
  // detectable range of the code. A flip added to a word that already holds
  // one avoids that bit, which would otherwise be flipped back.
  task automatic inject(int slot, int word, int count);
    int first;
    int second;
    do first = $urandom_range(CODE_W - 1);
    while (slot_flips[slot][word] == 1 && first == slot_first_flip[slot][word]);
    do second = $urandom_range(CODE_W - 1); while (second == first);
    if (slot_flips[slot][word] == 0) slot_first_flip[slot][word] = first;
    flip_storage(slot, word * CODE_W + first);
    slot_flips[slot][word]++;
    n_flips++;
    if (count == 2) begin
      flip_storage(slot, word * CODE_W + second);
      slot_flips[slot][word]++;
      n_flips++;
    end
  endtask

  // Three flips whose syndrome names a pad bit of the last word: the code
  // miscorrects the word, and the buffer must see the pad bit and refuse it
  function automatic int code_position(int data_bit);
    int count = -1;
    for (int position = 3; position < CODE_W; position++) begin
      if ((position & (position - 1)) != 0) begin
        count++;
        if (count == data_bit) return position;
      end
    end
    return -1;
  endfunction

  int n_alias = 0;
  int n_tag_alias = 0;

  // A code position of the last word holding a pad bit above the tag, which
  // makes a miscorrected word uncorrectable
  function automatic bit is_pad(int position);
    for (int d = PAD_LSB % `CTC_ECC_DATA_W; d < `CTC_ECC_DATA_W; d++) begin
      if (code_position(d) == position) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Three flips aliasing to a pad bit above the tag, or with to_tag to a
  // bit of the tag
  task automatic inject_alias(int slot, bit to_tag = 1'b0);
    int word;
    int pad;
    int first;
    int second;
    int third;
    word = WORDS - 1;
    if (to_tag) pad = code_position(REC_W % `CTC_ECC_DATA_W + $urandom_range(TAG_W - 1));
    else
      pad = code_position(
          `CTC_ECC_DATA_W - 1 - $urandom_range(`CTC_ECC_DATA_W - 1 - PAD_LSB % `CTC_ECC_DATA_W));
    do begin
      first  = $urandom_range(1, CODE_W - 1);
      second = $urandom_range(1, CODE_W - 1);
      third  = first ^ second ^ pad;
    end while (first == second || third == 0 || third >= CODE_W || third == first ||
               third == second || pad == first || pad == second || pad == third ||
               (to_tag && (is_pad(first) || is_pad(second) || is_pad(third))));
    flip_storage(slot, word * CODE_W + first);
    flip_storage(slot, word * CODE_W + second);
    flip_storage(slot, word * CODE_W + third);
    slot_flips[slot][word] = 3;
    if (to_tag) begin
      slot_tag_alias[slot] = 1'b1;
      n_tag_alias++;
    end else begin
      n_alias++;
    end
  endtask

  // The data bits of the tag as stored in a slot, read through the back door
  // from the flop array
  function automatic logic [TAG_W-1:0] stored_tag(int slot);
    logic [TAG_W-1:0] tag;
    for (int i = 0; i < TAG_W; i++) begin
      int bit_index = (WORDS - 1) * CODE_W + code_position(REC_W % `CTC_ECC_DATA_W + i);
`ifdef CTC_ASAP7_MACROS
      tag[i] = 1'bx;
`else
      tag[i] = dut.u_ram.g_array.memory[slot][bit_index];
`endif
    end
    return tag;
  endfunction

  // Random injection between cycles
  bit inject_enable = 1'b0;
  always @(negedge clk) begin
    if (inject_enable && $urandom_range(999) < FLIP_PER_K) begin
      int slot;
      int word;
      slot = $urandom_range(DEPTH - 1);
      word = $urandom_range(WORDS - 1);
      if (slot_flips[slot][word] == 0) inject(slot, word, $urandom_range(1, 2));
      else if (slot_flips[slot][word] == 1) inject(slot, word, 1);
    end
  end

  // ---------------------------------------------------------------------------
  // Monitor
  // ---------------------------------------------------------------------------
  int first_cycle_after_reset = 0;
  bit was_reset = 1'b1;

  int last_accept_cycle = -1;
  int n_first_on_time = 0;
  int n_short_resets = 0;

  tb_read_reset_cover #(
      .NAME        ("tb_l1buf"),
      .READ_LATENCY(READ_LATENCY),
      .MINIMUM     (SHORT_RESETS)
  ) u_read_cover (
      .clk        (clk),
      .rst_n      (rst_n),
      .read_accept(rd_valid && rd_ready)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      if (was_reset && rsp_valid) fail("response in reset");
      writes_pending.delete();
      responses.delete();
      model_fill = 0;
      model_last = '0;
      model_sbe_count = 0;
      model_dbe_count = 0;
      model_stale_count = 0;
      was_reset = 1'b1;
    end else begin
      bit write_now;
      write_now = (writes_pending.size() != 0) && (writes_pending[0].due == cycle);

      if (was_reset) first_cycle_after_reset = cycle;

      // Ready is low exactly in the write cycle
      n_ready_checks++;
      if (rd_ready !== !write_now)
        fail($sformatf("s_rd_ready %b in a %s cycle", rd_ready, write_now ? "write" : "read"));

      // Read requests
      if (rd_valid && rd_ready) begin
        response_t r;
        r = expect_read(rd_xing);
        r.first = was_reset;
        responses.push_back(r);
        n_reads++;
        last_accept_cycle = cycle;
        if (was_reset) n_first_cycle++;
      end

      // Record writes
      if (write_now) begin
        int slot;
        slot = int'(writes_pending[0].xing) % DEPTH;
        slot_rec[slot] = writes_pending[0].rec;
        slot_xing[slot] = writes_pending[0].xing;
        slot_tag_alias[slot] = 1'b0;
        for (int w = 0; w < WORDS; w++) slot_flips[slot][w] = 0;
        model_last = writes_pending[0].xing;
        if (model_fill < DEPTH) model_fill++;
        void'(writes_pending.pop_front());
      end
      if (rec_valid) writes_pending.push_back('{cycle + WRITE_DELAY, rec_xing, rec_data});

      // Responses. One within the read latency after reset belongs to a read
      // accepted before it.
      if (rsp_valid && cycle - first_cycle_after_reset < READ_LATENCY) begin
        fail($sformatf("response %0d cycles after reset, for a read accepted before it",
                       cycle - first_cycle_after_reset));
      end else if (rsp_valid) begin
        if (responses.size() == 0) begin
          fail("response without a request");
        end else begin
          response_t r;
          r = responses.pop_front();
          checks++;
          if (r.due != cycle) fail($sformatf("response due at %0d", r.due));
          else if (r.first) n_first_on_time++;
          if (rsp_flags !== r.flags) fail($sformatf("flags %b expected %b", rsp_flags, r.flags));
          if (rsp_rec !== r.rec) fail("record data differs from the model");
          if (r.flags[`CTC_REC_FLAG_NODATA]) n_nodata++;
          if (r.flags[`CTC_REC_FLAG_SBE]) n_sbe++;
          if (r.flags[`CTC_REC_FLAG_DBE]) n_dbe++;
          if (r.stale) n_stale++;
          model_sbe_count = (model_sbe_count + r.sbe_words > CNT_MAX) ? CNT_MAX :
              model_sbe_count + r.sbe_words;
          model_dbe_count = (model_dbe_count + r.dbe_words > CNT_MAX) ? CNT_MAX :
              model_dbe_count + r.dbe_words;
          if (r.stale && model_stale_count < CNT_MAX) model_stale_count++;
        end
      end else if (responses.size() != 0 && responses[0].due <= cycle) begin
        fail("response missing");
        void'(responses.pop_front());
      end
      was_reset = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Record stream
  // ---------------------------------------------------------------------------
  // One record per crossing at a fixed phase, starting with crossing FIRST
  bit                stream_on = 1'b0;
  bit                stream_pause = 1'b0;
  bit                skip_next = 1'b0;
  logic [XING_W-1:0] skipped_xing;
  int                phase = 0;
  int                crossing = 0;
  logic [XING_W-1:0] stream_first = '0;

  function automatic logic [REC_W-1:0] random_record();
    logic [REC_W-1:0] value = '0;
    for (int i = 0; i < REC_W; i += 32) value = (value << 32) | REC_W'($urandom);
    return value;
  endfunction

  always @(posedge clk) begin
    rec_valid <= 1'b0;
    if (!rst_n || !stream_on) begin
      phase    <= 0;
      crossing <= 0;
    end else if (!stream_pause) begin
      phase <= (phase == 9) ? 0 : phase + 1;
      if (phase == 9) crossing <= crossing + 1;
      if (phase == REC_PHASE && crossing >= REC_LAG) begin
        if (skip_next) begin
          // A record write lost upstream: the slot keeps the crossing 512
          // earlier
          skip_next    <= 1'b0;
          skipped_xing <= stream_first + XING_W'(crossing - REC_LAG);
        end else begin
          rec_valid <= 1'b1;
          rec_xing  <= stream_first + XING_W'(crossing - REC_LAG);
          rec_data  <= random_record();
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read driver
  // ---------------------------------------------------------------------------
  // Requests hold until accepted. Crossings are drawn around the newest
  // record so that hits, no-data reads and overwritten slots all occur.
  int read_percent = 60;
  bit hot_slot_mode = 1'b0;
  logic [XING_W-1:0] hot_xing;
  bit directed_mode = 1'b0;
  logic directed_valid = 1'b0;
  logic [XING_W-1:0] directed_xing;

  function automatic logic [XING_W-1:0] pick_crossing();
    int pick;
    pick = $urandom_range(99);
    if (hot_slot_mode) return hot_xing;
    if (pick < 70) return model_last - XING_W'($urandom_range(40));
    if (pick < 85) return model_last - XING_W'($urandom_range(DEPTH + 8));
    if (pick < 95) return model_last + XING_W'($urandom_range(1, 6));
    return XING_W'($urandom);
  endfunction

  // A request may already wait in reset, so that one meets the first cycle
  // after it
  always @(posedge clk) begin
    if (directed_mode) begin
      if (!rd_valid || rd_ready || !rst_n) begin
        rd_valid       <= directed_valid;
        rd_xing        <= directed_xing;
        directed_valid <= 1'b0;
      end
    end else if (!rd_valid || rd_ready || !rst_n) begin
      rd_valid <= ($urandom_range(99) < read_percent);
      rd_xing  <= pick_crossing();
    end
  end

  // ---------------------------------------------------------------------------
  // Register checks
  // ---------------------------------------------------------------------------
  task automatic quiet(int cycles);
    read_percent = 0;
    repeat (cycles) @(posedge clk);
  endtask

  task automatic read_register(logic [`CTC_REG_AW-1:0] address, int expected, bit owned);
    @(negedge clk);
    reg_rd   = 1'b1;
    reg_addr = address;
    @(negedge clk);
    reg_rd = 1'b0;
    n_reg++;
    checks++;
    if (!owned) begin
      if (reg_ack !== 1'b0 || reg_rdata !== '0) fail($sformatf("answer for foreign %h", address));
    end else if (reg_ack !== 1'b1) begin
      fail($sformatf("no acknowledge for %h", address));
    end else if (reg_rdata !== 16'(expected)) begin
      fail($sformatf("register %h reads %0d expected %0d", address, reg_rdata, expected));
    end
    repeat (3) begin
      @(negedge clk);
      if (reg_ack !== 1'b0 || reg_rdata !== '0) fail("acknowledge or data without a request");
    end
  endtask

  task automatic check_registers();
    quiet(12);
    read_register(`CTC_A_L1_SBE_CNT, model_sbe_count, 1'b1);
    read_register(`CTC_A_L1_DBE_CNT, model_dbe_count, 1'b1);
    read_register(`CTC_A_L1_STALE_CNT, model_stale_count, 1'b1);
    read_register(`CTC_A_L1_STALE_CNT + 16'h1, 0, 1'b0);
    read_register(`CTC_A_L1_SBE_CNT - 16'h1, 0, 1'b0);
    read_register(`CTC_A_DROP_CNT, 0, 1'b0);
  endtask

  task automatic clear_counters();
    quiet(12);
    @(negedge clk);
    clear = 1'b1;
    @(negedge clk);
    clear = 1'b0;
    model_sbe_count = 0;
    model_dbe_count = 0;
    model_stale_count = 0;
    read_register(`CTC_A_L1_SBE_CNT, 0, 1'b1);
    read_register(`CTC_A_L1_DBE_CNT, 0, 1'b1);
    read_register(`CTC_A_L1_STALE_CNT, 0, 1'b1);
  endtask

  // ---------------------------------------------------------------------------
  // Saturation: one slot read again and again with a flip in every word
  // ---------------------------------------------------------------------------
  task automatic saturate(int flips);
    int slot;
    quiet(12);
    hot_xing = model_last - 16'd3;
    slot = int'(hot_xing) % DEPTH;
    for (int w = 0; w < WORDS; w++) begin
      if (slot_flips[slot][w] == 0) inject(slot, w, flips);
      else if (slot_flips[slot][w] == 1 && flips == 2) inject(slot, w, 1);
    end
    stream_pause  = 1'b1;
    hot_slot_mode = 1'b1;
    read_percent  = 100;
    wait (flips == 1 ? model_sbe_count == CNT_MAX : model_dbe_count == CNT_MAX);
    repeat (200) @(posedge clk);
    hot_slot_mode = 1'b0;
    stream_pause  = 1'b0;
    check_registers();
  endtask

  task automatic alias_check(int reads);
    int slot;
    quiet(12);
    stream_pause = 1'b1;
    hot_xing = model_last - 16'd7;
    forever begin
      int flips = 0;
      slot = int'(hot_xing) % DEPTH;
      for (int w = 0; w < WORDS; w++) flips += slot_flips[slot][w];
      if (flips == 0) break;
      hot_xing--;
    end
    @(negedge clk);
    inject_alias(slot);
    hot_slot_mode = 1'b1;
    read_percent  = 100;
    wait (model_dbe_count >= reads);
    hot_slot_mode = 1'b0;
    stream_pause  = 1'b0;
    check_registers();
  endtask

  // ---------------------------------------------------------------------------
  // Directed reads
  // ---------------------------------------------------------------------------
  // One read, checked by the monitor against the model, and the stale count
  // the model expects after it
  task automatic read_one(logic [XING_W-1:0] xing, int expect_stale, string what);
    @(negedge clk);
    directed_xing  = xing;
    directed_valid = 1'b1;
    repeat (READ_LATENCY + 6) @(posedge clk);
    checks++;
    if (model_stale_count != expect_stale)
      fail($sformatf("%s: read of %0d leaves a stale count of %0d, expected %0d", what, xing,
                     model_stale_count, expect_stale));
  endtask

  task automatic directed_begin();
    quiet(12);
    directed_mode = 1'b1;
    repeat (4) @(posedge clk);
  endtask

  task automatic directed_end();
    directed_mode = 1'b0;
  endtask

  // A write lost upstream leaves the crossing 512 earlier in its slot, which
  // must read as no-data and count, like an overwritten crossing. Crossings
  // not yet written do not count.
  task automatic stale_cases();
    logic [XING_W-1:0] skipped;
    directed_begin();
    clear_counters();
    if (model_fill != DEPTH) fail("ring not full before the stale cases");

    // Skipped write
    dut.u_ctc_l1buf_sva.order_check = 1'b0;
    @(negedge clk);
    skip_next = 1'b1;
    wait (skip_next == 1'b0);
    skipped = skipped_xing;
    wait (model_last == skipped + 16'd2);
    repeat (4) @(posedge clk);
    dut.u_ctc_l1buf_sva.order_check = 1'b1;
    read_one(skipped - 16'd1, 0, "crossing before the skipped write");
    read_one(skipped, 1, "skipped write");
    read_one(skipped + 16'd1, 1, "crossing after the skipped write");
    read_one(skipped, 2, "skipped write read again");

    // Overwritten crossings, and the oldest still in the ring
    stream_pause = 1'b1;
    repeat (12) @(posedge clk);
    read_one(model_last - 16'(DEPTH - 1), 2, "oldest crossing in the ring");
    read_one(model_last - 16'(DEPTH), 3, "crossing just overwritten");
    read_one(model_last - 16'(DEPTH + 200), 4, "crossing long overwritten");
    read_one(model_last - 16'h7FFF, 5, "oldest crossing by signed difference");

    // Not yet written
    read_one(model_last + 16'd1, 5, "next crossing");
    read_one(model_last + 16'h8000, 5, "crossing half the index range ahead");
    stream_pause = 1'b0;
    directed_end();

    // The register reads the count and clears
    check_registers();
    if (model_stale_count != 5) fail("stale count not 5 after the directed reads");
    clear_counters();
  endtask

  // The tag is stored above the record, and a flip in it is corrected; three
  // flips that miscorrect it make the entry another crossing's
  task automatic tag_cases();
    logic [XING_W-1:0] xing;
    int slot;
    directed_begin();
    stream_pause = 1'b1;
    repeat (12) @(posedge clk);
    // Back door: the stored tag of the newest crossings
`ifndef CTC_ASAP7_MACROS
    for (int age = 0; age < 40; age++) begin
      xing = model_last - 16'(age);
      slot = int'(xing) % DEPTH;
      n_tag_checks++;
      checks++;
      if (slot_flips[slot][WORDS-1] == 0 && stored_tag(slot) !== slot_xing[slot][XING_W-1:ADDR_W])
        fail($sformatf("slot %0d stores tag %h for crossing %0d", slot, stored_tag(slot),
                       slot_xing[slot]));
    end
`endif
    if (model_last[XING_W-1:ADDR_W] == '0) fail("tag cases need a crossing with a nonzero tag");
    // One flip in each tag bit, each in its own slot
    for (int i = 0; i < TAG_W; i++) begin
      xing = model_last - 16'(50 + i);
      slot = int'(xing) % DEPTH;
      for (int w = 0; w < WORDS; w++) begin
        if (slot_flips[slot][w] != 0) fail("tag case slot not clean");
      end
      @(negedge clk);
      flip_storage(slot, (WORDS - 1) * CODE_W + code_position(REC_W % `CTC_ECC_DATA_W + i));
      slot_flips[slot][WORDS-1] = 1;
      slot_first_flip[slot][WORDS-1] = code_position(REC_W % `CTC_ECC_DATA_W + i);
      n_flips++;
      read_one(xing, model_stale_count, $sformatf("flip in tag bit %0d", i));
    end
    // Three flips that decode as a single error in a tag bit
    xing = model_last - 16'd70;
    slot = int'(xing) % DEPTH;
    @(negedge clk);
    inject_alias(slot, 1'b1);
    read_one(xing, model_stale_count + 1, "tag miscorrected by three flips");
    stream_pause = 1'b0;
    directed_end();
    check_registers();
  endtask

  // Reads after reset, of crossings written before it, count nothing
  task automatic reset_cases(logic [XING_W-1:0] old_last);
    directed_begin();
    read_one(old_last, 0, "newest crossing before reset");
    read_one(old_last - 16'd5, 0, "crossing written before reset");
    read_one(old_last - 16'(DEPTH + 5), 0, "crossing overwritten before reset");
    read_one(16'd0, 0, "crossing 0 after reset");
    directed_end();
    read_register(`CTC_A_L1_STALE_CNT, 0, 1'b1);
  endtask

  // The stale count saturates
  task automatic saturate_stale();
    quiet(12);
    stream_pause  = 1'b1;
    hot_xing      = model_last - 16'(DEPTH + 3);
    hot_slot_mode = 1'b1;
    read_percent  = 100;
    wait (model_stale_count == CNT_MAX);
    repeat (200) @(posedge clk);
    hot_slot_mode = 1'b0;
    stream_pause  = 1'b0;
    check_registers();
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  task automatic reset_for(int cycles);
    read_percent = 100;
    @(negedge clk);
    rst_n = 1'b0;
    stream_on = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic traffic(int cycles, int percent);
    read_percent = percent;
    repeat (cycles) @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Short resets
  // ---------------------------------------------------------------------------
  // Reset starts offset cycles after the edge that accepted a read. A read
  // waits through reset, so the first edge after it accepts one, and that
  // read must be answered READ_LATENCY cycles later.
  task automatic short_reset(int offset, int cycles);
    int answered;
    read_percent = 80;
    do @(negedge clk); while (last_accept_cycle != cycle - 1);
    repeat (offset - 1) @(negedge clk);
    read_percent = 100;
    rst_n = 1'b0;
    stream_on = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    answered = n_first_on_time;
    n_short_resets++;

    repeat (READ_LATENCY + 2) @(posedge clk);
    read_percent = 70;
    checks++;
    if (n_first_on_time != answered + 1)
      fail($sformatf("first read after a %0d-cycle reset, %0d after a read, not answered on time",
                     cycles, offset));

    repeat ($urandom_range(12)) @(posedge clk);
    stream_on = 1'b1;
    traffic($urandom_range(300, 1500), 70);
  endtask

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $error("TEST FAILED tb_l1buf: watchdog at cycle %0d", cycle);
    $fatal(1);
  end

  initial begin
    $display("TEST STARTED tb_l1buf N_BOARDS=%0d words=%0d", N_BOARDS, WORDS);
    rst_n    = 1'b0;
    read_percent = 100;
    clear    = 1'b0;
    reg_rd   = 1'b0;
    reg_addr = '0;
    rec_valid = 1'b0;
    rec_xing = '0;
    rec_data = '0;

    // The storage starts from random contents, as after power-up
    for (int s = 0; s < DEPTH; s++) begin
      for (int w = 0; w < WORDS; w++) slot_flips[s][w] = 0;
    end
    repeat (4) @(negedge clk);

    // Reads from the first cycle after reset, before any record
    read_percent = 100;
    rst_n = 1'b1;
    stream_first = '0;
    repeat (20) @(posedge clk);
    stream_on = 1'b1;

    // Fill the ring and run random traffic with injected errors
    traffic(DEPTH * 10 + 200, 50);
    inject_enable = 1'b1;
    traffic(TRAFFIC, 60);
    check_registers();
    // Every slot rewritten without flips, so the directed cases know their
    // outcome
    inject_enable = 1'b0;
    traffic(DEPTH * 10 + 200, 60);
    stale_cases();
    tag_cases();
    inject_enable = 1'b1;

    // Reset in mid-traffic, with stale ring contents and flips left behind
    traffic(137, 80);
    begin
      logic [XING_W-1:0] old_last;
      old_last = model_last;
      reset_for(3);
      reset_cases(old_last);
    end
    read_percent = 100;
    repeat (30) @(posedge clk);
    stream_on = 1'b1;
    traffic(TRAFFIC / 2, 70);
    check_registers();
    clear_counters();

    // Counter saturation
    inject_enable = 1'b0;
    saturate(1);
    saturate(2);
    saturate_stale();
    clear_counters();
    alias_check(20);
    clear_counters();

    // Crossing index wrap from a start near the top of the range
    reset_for(2);
    stream_first = 16'hFFFF - 16'd300;
    read_percent = 70;
    @(posedge clk);
    stream_on = 1'b1;
    inject_enable = 1'b1;
    traffic(DEPTH * 10 + 4000, 60);
    inject_enable = 1'b0;
    check_registers();

    // Short resets against reads in flight, under traffic
    if (SHORT_RESETS > 0) begin
      inject_enable = 1'b1;
      for (int round = 0; round < SHORT_RESETS; round++) begin
        for (int length = 1; length <= 4; length++) begin
          for (int offset = 1; offset <= READ_LATENCY; offset++)
            short_reset(offset, (length == 4) ? $urandom_range(4, 12) : length);
        end
      end
      inject_enable = 1'b0;
      check_registers();
    end

    quiet(10);
    u_read_cover.print();
    if (errors == 0 && checks > TRAFFIC / 2 && n_nodata > 100 && n_sbe > 20 && n_dbe > 20 &&
        n_first_cycle >= 2 && n_reg >= 20 && n_alias == 1 && n_tag_alias == 1 &&
        n_stale > 100 && u_read_cover.done() && n_first_on_time >= n_short_resets) begin
      $display(
          "TEST PASSED tb_l1buf checks=%0d reads=%0d nodata=%0d sbe=%0d dbe=%0d stale=%0d flips=%0d tags=%0d",
          checks + n_ready_checks, n_reads, n_nodata, n_sbe, n_dbe, n_stale, n_flips, n_tag_checks);
    end else begin
      $error(
          "TEST FAILED tb_l1buf errors=%0d checks=%0d nodata=%0d sbe=%0d dbe=%0d stale=%0d first=%0d short=%0d/%0d",
          errors, checks, n_nodata, n_sbe, n_dbe, n_stale, n_first_cycle, n_first_on_time,
          n_short_resets);
    end
    $finish;
  end

endmodule

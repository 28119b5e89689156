// ===========================================================================
// tb_model.sv : directed self-checks of the reference model
// ===========================================================================
module tb_model;
  import ctc_model_pkg::*;

  localparam int N_BOARDS = 4;
  localparam int N_CH     = 16 * N_BOARDS;

  ctc_model       model;
  bit [BINS-1:0]  vec[];
  bit             frame_valid;
  bit [15:0]      frame;
  int             checks;
  int             errors;
  longint         cycle;

  // -------------------------------------------------------------------------
  // Helpers
  // -------------------------------------------------------------------------
  task automatic check(string what, longint seen, longint expected);
    checks++;
    if (seen !== expected) begin
      errors++;
      $error("%s: expected %0h, seen %0h", what, expected, seen);
    end
  endtask

  function automatic bit [15:0] cmd_frame(bit l1a, bit bcr, bit ecr);
    bit [10:0] d;
    d = '0;
    d[FC_L1A] = l1a;
    d[FC_BCR] = bcr;
    d[FC_ECR] = ecr;
    return ctc_frame_code::encode(d);
  endfunction

  // One crossing with the pulses set up in vec, then clear them
  task automatic crossing(bit valid = 0, bit [15:0] f = 16'h0);
    model.step_crossing(vec, valid, f, cycle);
    cycle += PHASES;
    foreach (vec[c]) vec[c] = '0;
  endtask

  task automatic idle(int n);
    repeat (n) crossing();
  endtask

  // One crossing with the stream decision at phase 2, the L1A one at 9,
  // and the record intake in every cycle
  task automatic decided_crossing(bit valid = 0, bit [15:0] f = 16'h0);
    longint start;
    start = cycle;
    crossing(valid, f);
    for (int p = 0; p < PHASES; p++) begin
      if (p == 2) model.decide_streams(model.xing, start + 2);
      if (p == 9) model.decide_slots(model.xing, start + 9);
      model.intake_cycle(start + p, model.xing, p);
    end
  endtask

  task automatic decided_idle(int n);
    repeat (n) decided_crossing();
  endtask

  // The serializer takes the oldest events, headers and trailers a cycle
  // before the current one
  task automatic send_events(int count);
    repeat (count) begin
      ctc_event sent;
      sent = model.event_queue.pop_front();
      model.header_transferred(cycle - 2);
      model.trailer_offered(cycle - 1);
      if (!sent.busy) model.trailer_transferred(cycle - 1, sent.frame);
    end
  endtask

  // Eight write frames of one addressed write, one per crossing
  task automatic fc_write(bit [15:0] address, bit [15:0] data);
    bit [31:0] word;
    word = {address, data};
    for (int i = 0; i < 8; i++) begin
      bit [10:0] d;
      d = '0;
      d[FC_WR_VALID] = 1;
      d[FC_WR_FIRST] = (i == 0);
      d[10:7] = word[31 - 4 * i -: 4];
      crossing(1, ctc_frame_code::encode(d));
    end
  endtask

  // -------------------------------------------------------------------------
  // Failover helpers: a model of its own, both inputs per crossing
  // -------------------------------------------------------------------------
  ctc_model       fm;
  bit [BINS-1:0]  fvec[];
  longint         fcycle;

  localparam bit [15:0] IDLE = 16'h5A35;
  localparam bit [15:0] L1A  = 16'h5A3A;

  task automatic pair(bit av, bit [15:0] af, bit bv, bit [15:0] bf);
    fm.step_crossing(fvec, av, af, fcycle, bv, bf);
    fcycle += PHASES;
  endtask

  function automatic bit [15:0] data_frame(bit [10:0] d);
    return ctc_frame_code::encode(d);
  endfunction

  // The same write frames on both inputs, or on A alone
  task automatic pair_write(bit [15:0] address, bit [15:0] data, bit b_too = 1);
    bit [31:0] word;
    word = {address, data};
    for (int i = 0; i < 8; i++) begin
      bit [10:0] d;
      d = '0;
      d[FC_WR_VALID] = 1;
      d[FC_WR_FIRST] = (i == 0);
      d[10:7] = word[31 - 4 * i -: 4];
      pair(1, data_frame(d), b_too, data_frame(d));
    end
  endtask

  // Both inputs idle for n crossings, or one of them missing
  task automatic pair_idle(int n, bit av = 1, bit bv = 1);
    repeat (n) pair(av, IDLE, bv, IDLE);
  endtask

  function automatic ctc_fo_step last_step();
    return fm.fo_steps[fm.fo_steps.size() - 1];
  endfunction

  // Noise monitor model and its crossings
  ctc_model       nm;
  bit [BINS-1:0]  nvec[];
  longint         ncycle;

  task automatic nstep(bit valid = 0, bit [15:0] f = 16'h0);
    nm.step_crossing(nvec, valid, f, ncycle);
    ncycle += PHASES;
    foreach (nvec[c]) nvec[c] = '0;
  endtask

  // Steps up to the crossing whose BCID is b, which the next nstep steps
  task automatic nstep_to_bcid(int b);
    while (nm.bcid_next != b) nstep();
  endtask

  // An I2C write completed in the last crossing stepped
  task automatic nwrite(bit [15:0] address, bit [15:0] data);
    nm.i2c_write(address, data, ncycle - 5, ncycle - 5);
  endtask

  // A write completed in the given cycle, reported now
  task automatic nwrite_at(bit [15:0] address, bit [15:0] data, longint done);
    nm.i2c_write(address, data, done, done);
  endtask

  // Steps through the next orbit boundary, returning its cycle (B,0)
  task automatic nstep_boundary(output longint b);
    nstep_to_bcid(0);
    nstep();
    b = nm.xing_cycle;
  endtask

  // Quiet edges of one channel in the crossing of BCID 100
  task automatic nquiet_edges(int c, bit [BINS-1:0] v);
    nstep_to_bcid(100);
    nvec[c] = v;
    nstep();
  endtask

  // Whether a read in one cycle can return the value
  function automatic bit nshows(bit [15:0] address, int v, longint at);
    bit [15:0] expected;
    return nm.drift_read_ok(address, 16'(v), at, at, expected);
  endfunction

  // -------------------------------------------------------------------------
  // Regional readout helpers: a model of their own, with a used frame in
  // every crossing unless told otherwise, and the decisions and record
  // intake of every cycle
  // -------------------------------------------------------------------------
  ctc_model       rm;
  bit [BINS-1:0]  rvec[];
  longint         rcycle;

  task automatic rstep_frame(bit valid, bit [15:0] f);
    longint start;
    start = rcycle;
    rm.step_crossing(rvec, valid, f, rcycle);
    rcycle += PHASES;
    for (int p = 0; p < PHASES; p++) begin
      if (p == 2) rm.decide_streams(rm.xing, start + 2);
      if (p == 9) rm.decide_slots(rm.xing, start + 9);
      rm.intake_cycle(start + p, rm.xing, p);
    end
  endtask

  task automatic rstep(bit valid = 1, bit [10:0] d = '0);
    rstep_frame(valid, ctc_frame_code::encode(d));
  endtask

  function automatic bit [10:0] r3_bits(bit [3:0] mask);
    bit [10:0] d;
    d = '0;
    d[FC_WR_FIRST] = 1;
    d[10:7] = mask;
    return d;
  endfunction

  function automatic bit [10:0] write_bits(bit [31:0] word, int i);
    bit [10:0] d;
    d = '0;
    d[FC_WR_VALID] = 1;
    d[FC_WR_FIRST] = (i == 0);
    d[10:7] = word[31 - 4 * i -: 4];
    return d;
  endfunction

  // Record read by an R3 decoded in the next step, at R3_LATENCY 400
  function automatic ctc_record r3_target(int bcid);
    ctc_record r;
    longint t;
    t = rm.xing + 1 - 400;
    r = new(t);
    r.bcid = bcid;
    rm.record[t] = r;
    return r;
  endfunction

  function automatic void add_slot(ctc_record r, int c, int fine, int tot, bit double = 0);
    if (r.count < REC_SLOTS) begin
      r.slot_ch[r.count]     = c;
      r.slot_fine[r.count]   = fine;
      r.slot_tot[r.count]    = tot;
      r.slot_double[r.count] = double;
    end
    r.map[c] = 1'b1;
    r.count++;
  endfunction

  task automatic expect_packet(string what, bit [31:0] expected[$]);
    ctc_event e;
    if (rm.packet_queue.size() == 0) begin
      errors++;
      $error("%s: no packet", what);
      return;
    end
    e = rm.packet_queue.pop_front();
    check({what, ": words"}, e.words.size(), expected.size());
    foreach (expected[i])
      if (i < e.words.size()) check($sformatf("%s: word %0d", what, i), e.words[i], expected[i]);
  endtask

  initial begin
    ctc_primitive p;
    ctc_record    r;
    ctc_event     e;
    bit [10:0]    data;
    bit [15:0]    value;
    int           outcome;
    ctc_noise_decision d;
    longint       b1_cycle, b2_cycle, b3_cycle;
    longint       e1, e2, e3, e4, e5, e6;
    int           number, skips;
    bit           found;
    int           pushed;

    $display("TEST STARTED tb_model");
    vec   = new[N_CH];
    model = new(N_BOARDS);
    cycle = 100;

    // -----------------------------------------------------------------------
    // Frame code, worked by hand
    // -----------------------------------------------------------------------
    // Code words 0x000F (L1A), 0xFFFF and 0x0000, sent XOR 0x5A35
    check("encode L1A", ctc_frame_code::encode(11'h001), 16'h5A3A);
    check("encode all ones", ctc_frame_code::encode(11'h7FF), 16'hA5CA);
    check("encode zero", ctc_frame_code::encode(11'h000), 16'h5A35);

    // Code 0x002F (bit 5 flipped), 0x000E (parity bit flipped), 0x006F
    // (bits 5 and 6 flipped), each on the wire
    outcome = ctc_frame_code::decode(16'h5A1A, data);
    check("single error outcome", outcome, 1);
    check("single error data", data, 11'h001);
    outcome = ctc_frame_code::decode(16'h5A3B, data);
    check("parity bit error outcome", outcome, 1);
    check("parity bit error data", data, 11'h001);
    outcome = ctc_frame_code::decode(16'h5A5A, data);
    check("double error outcome", outcome, 2);

    // A stuck link checks as 0x5A35 or 0xA5CA: even weight, syndrome 3
    outcome = ctc_frame_code::decode(16'h0000, data);
    check("stuck at 0 is a double error", outcome, FRAME_DOUBLE);
    outcome = ctc_frame_code::decode(16'hFFFF, data);
    check("stuck at 1 is a double error", outcome, FRAME_DOUBLE);
    outcome = ctc_frame_code::decode(16'h000F, data);
    check("unpatterned L1A is a double error", outcome, FRAME_DOUBLE);

    // -----------------------------------------------------------------------
    // One hit: channel 3, crossing 2, bins 17 to 21
    // -----------------------------------------------------------------------
    idle(2);
    vec[3][21:17] = 5'h1F;
    crossing();
    p = model.prim_queue[$];
    check("empty primitive count", p.count, 0);
    idle(3);
    r = model.record[2];
    check("record map", r.map[63:0], 64'h8);
    check("record count", r.count, 1);
    check("slot channel", r.slot_ch[0], 3);
    check("slot fine", r.slot_fine[0], 17);
    check("slot tot", r.slot_tot[0], 5);
    check("slot double", r.slot_double[0], 0);
    check("record bcid", r.bcid, 2);

    // Second edge inside the dead time (4): crossing 6, bins 4 and 8
    vec[5][4] = 1;
    vec[5][8] = 1;
    // Two edges in one word: channel 6, bins 0 and 2
    vec[6][0] = 1;
    vec[6][2] = 1;
    // Long pulse: channel 7, bins 5 to 39 and the next crossing
    vec[7][39:5] = '1;
    crossing();
    vec[7] = '1;
    crossing();
    vec[7] = '1;
    crossing();
    idle(3);
    r = model.record[6];
    check("dead time map", r.map[63:0], 64'hE0);
    check("dead time double", r.slot_double[0], 1);
    check("dead time tot", r.slot_tot[0], 1);
    check("same word double", r.slot_double[1], 1);
    check("same word fine", r.slot_fine[1], 0);
    check("long pulse tot", r.slot_tot[2], 63);
    check("long pulse double", r.slot_double[2], 0);

    // Second pulse just outside the dead time starts a hit that merges
    vec[5][4] = 1;
    vec[5][9] = 1;
    crossing();
    idle(3);
    r = model.record[12];
    check("merged count", r.count, 1);
    check("merged double", r.slot_double[0], 1);
    check("merged fine", r.slot_fine[0], 4);
    check("merges", model.hits_merged, 1);

    // -----------------------------------------------------------------------
    // Configuration by fast-command writes and a BCR boundary
    // -----------------------------------------------------------------------
    fc_write(A_CH_CFG + 10, 16'h0F0A);   // fine 10, coarse 15
    fc_write(A_CH_CFG + 11, 16'h000A);   // fine 10
    fc_write(A_L1_LATENCY, 16'd500);     // clamped to 480
    fc_write(A_PHASE, 16'd45);           // refused
    fc_write(A_L1_LATENCY, 16'd16);
    fc_write(A_CMD, 16'h0001);
    check("range errors", model.cfg.range_err_cnt, 2);
    void'(model.read_register(A_L1_LATENCY, value));
    check("latency shadow", value, 16);
    void'(model.read_register(A_ACTIVE | A_L1_LATENCY, value));
    check("latency active before commit", value, 400);
    void'(model.read_register(A_CFG_STATUS, value));
    check("commit pending", value, 16'h5);
    idle(3);
    crossing(1, cmd_frame(0, 1, 0));     // BCR, skew A 0
    // BCR released in this crossing, so the next one has BCID 0
    crossing();
    check("bcid after bcr", model.bcid(model.xing), 0);
    void'(model.read_register(A_ACTIVE | A_L1_LATENCY, value));
    check("latency active after commit", value, 16);
    check("commit count", model.cfg.commit_cnt, 1);
    check("orbit error on first bcr", model.orbit_err_cnt, 0);

    // Carry: channel 11 at fine 10, bins 29 and 30 of two crossings
    begin
      longint x0;
      x0 = model.xing + 1;
      vec[11][29] = 1;
      crossing();
      vec[11][30] = 1;
      crossing();
      idle(4);
      r = model.record[x0];
      check("s=39 fine", r.slot_fine[0], 39);
      check("s=39 map", r.map[11], 1);
      r = model.record[x0 + 2];
      check("s=40 fine", r.slot_fine[0], 0);
      check("s=40 map", r.map[11], 1);
      check("s=40 count", r.count, 1);
    end

    // Queue full: channel 10 at coarse 15, a hit in seven crossings
    begin
      longint x0;
      x0 = model.xing + 1;
      for (int i = 0; i < 7; i++) begin
        vec[10][10] = 1;
        crossing();
      end
      check("drops", model.drop_cnt[0], 1);
      idle(20);
      r = model.record[x0 + 15 + 6];
      check("dropped overflow", r.overflow, 1);
      check("dropped count", r.count, 0);
      r = model.record[x0 + 15 + 5];
      check("kept count", r.count, 1);
      check("kept overflow", r.overflow, 0);
    end

    // -----------------------------------------------------------------------
    // Roads: layers of 16 strips, width 1
    // -----------------------------------------------------------------------
    p = model.road_find(64'h0000_0020_0020_0020, 1);
    check("three layers count", p.count, 1);
    check("three layers strip", p.strip[5:0], 5);
    check("three layers mask", p.layers[3:0], 4'h7);
    p = model.road_find(64'h0000_0500_0500_0500, 1);
    check("touching tracks count", p.count, 2);
    check("touching tracks strip 0", p.strip[5:0], 8);
    check("touching tracks strip 1", p.strip[11:6], 10);
    check("touching tracks overflow", p.overflow, 0);
    p = model.road_find(64'h0400_0400_0400_0400, 0);
    check("width 0 strip", p.strip[5:0], 10);
    check("width 0 mask", p.layers[3:0], 4'hF);
    p = model.road_find(64'h5555_5555_5555_0000, 0);
    check("many roads count", p.count, 4);
    check("many roads overflow", p.overflow, 1);
    check("many roads last strip", p.strip[23:18], 6);

    // -----------------------------------------------------------------------
    // L1A at latency 16 over a hit in its triggered crossing
    // -----------------------------------------------------------------------
    begin
      longint xt;
      int     bt;
      idle(2);
      xt = model.xing + 1;
      vec[3][12] = 1;
      crossing();
      bt = model.bcid(xt);
      idle(15);
      crossing(1, cmd_frame(1, 0, 0));
      model.decide_slots(model.xing, cycle);
      check("events", model.event_queue.size(), 1);
      e = model.event_queue.pop_front();
      check("event size", e.words.size(), 5);
      check("header 0", e.words[0], 32'hA000_0000);
      check("header 1", e.words[1], {20'hB0000, 12'(bt)} | 32'h0000_3000);
      check("crossing word", e.words[2], {4'hC, 3'd1, 4'd0, 9'd1, 12'(bt)});
      check("hit word", e.words[3], {4'h8, 4'd0, 8'd3, 2'd0, 6'd12, 2'd0, 6'd1});
      check("trailer", e.words[4], 32'hE000_0005);
    end

    // ECR with an L1A in the same frame takes the reset value
    fc_write(A_ECR_RESET_LO, 16'hFFFE);
    fc_write(A_ECR_RESET_HI, 16'h00FF);
    fc_write(A_CMD, 16'h0001);
    idle(3);
    crossing(1, cmd_frame(0, 1, 0));
    idle(2);
    crossing(1, cmd_frame(1, 0, 1));
    crossing();
    crossing(1, cmd_frame(1, 0, 0));
    crossing();
    crossing(1, cmd_frame(1, 0, 0));
    model.decide_slots(model.xing, cycle);
    check("events after ecr", model.event_queue.size(), 3);
    check("l1id after ecr", model.event_queue[0].l1id, 24'hFFFFFE);
    check("l1id before wrap", model.event_queue[1].l1id, 24'hFFFFFF);
    check("l1id after wrap", model.event_queue[2].l1id, 0);
    check("orbit error", model.orbit_err_cnt, 1);

    // Write errors: a lone nibble frame, then a sequence cut short
    begin
      bit [10:0] d;
      d = '0;
      d[FC_WR_VALID] = 1;
      crossing(1, ctc_frame_code::encode(d));
      d[FC_WR_FIRST] = 1;
      crossing(1, ctc_frame_code::encode(d));
      crossing();
      check("write errors", model.write_err_cnt, 2);
    end

    // Busy: four slots are held, so the last four of sixteen L1As find none
    model.event_queue.delete();
    for (int i = 0; i < 16; i++) begin
      crossing(1, cmd_frame(1, 0, 0));
      crossing();
      model.decide_slots(model.xing, cycle);
    end
    check("busy events", model.busy_event_cnt, 4);
    check("busy flag", model.event_queue[$].busy, 1);
    check("busy size", model.event_queue[$].words.size(), 3);

    // -----------------------------------------------------------------------
    // Descriptor entries: 16 slotted L1As, 104 busy ones past the 112 single
    // entries, then 15 runs opened after ECRs, so all 128 are in use. The
    // first event's entry is taken two cycles after its enqueue cycle, and
    // no trailer is offered, so L1A i finds i-1 entries in use.
    // -----------------------------------------------------------------------
    model.reset();
    model.event_queue.delete();
    cycle += 1000;
    idle(2);
    begin
      longint start;
      repeat (120) decided_crossing(1, cmd_frame(1, 0, 0));
      start = cycle - PHASES;
      decided_idle(1);
      check("busy L1As of the fill", model.busy_event_cnt, 104);
      check("enqueue cycle at the default window", model.event_queue[$].enqueue_cycle, start + 13);
      check("entries in use for the first event", model.event_queue[0].entries_in_use, 0);
      check("entries in use for L1A 112", model.event_queue[112].entries_in_use, 111);
      check("single busy entry at 111 entries", model.event_queue[112].run_form, 0);
      check("run opened at 112 entries", model.event_queue[113].entries_in_use, 112);
      check("first of the run with its BCID", model.event_queue[113].run_form, 0);
      check("second of the run", model.event_queue[114].run_form, 1);
      check("second of the run without BCID", model.event_queue[114].words[1], 32'hBC00_0000);
      check("last of the fill in the run", model.event_queue[$].run_form, 1);
      check("entries after the fill", model.entries.size(), 113);
      repeat (15) begin
        decided_crossing(1, cmd_frame(0, 0, 1));
        decided_crossing(1, cmd_frame(1, 0, 0));
      end
      decided_idle(1);
      check("run opened after an ECR", model.event_queue[$].run_form, 0);
      check("all entries in use", model.entries.size(), 128);
      check("nothing demoted with every slot held", model.demoted, 0);

      // Event 0's trailer lets the packer take event 1's entry: a slot is
      // free at 127 entries, so the next two L1As join the tail run and
      // one after an ECR opens a run
      send_events(1);
      decided_idle(1);
      decided_crossing(1, cmd_frame(1, 0, 0));
      decided_idle(1);
      check("demoted at 127 entries", model.demoted, 1);
      check("demoted L1A found 127 entries", model.event_queue[$].entries_in_use, 127);
      check("demoted L1A busy", model.event_queue[$].busy, 1);
      check("demoted L1A in the run", model.event_queue[$].run_form, 1);
      check("demoted L1A size", model.event_queue[$].words.size(), 3);
      check("demoted L1A counted", model.busy_event_cnt, 120);
      decided_crossing(1, cmd_frame(1, 0, 0));
      decided_crossing(1, cmd_frame(0, 0, 1));
      decided_crossing(1, cmd_frame(1, 0, 0));
      decided_idle(1);
      check("demoted after an ECR", model.demoted, 3);
      check("run opened in the last entry", model.event_queue[$].run_form, 0);
      check("slot given back", model.slots_used, 15);
      check("no RUN_LOST", model.run_lost, 0);

      // Two more leave: an L1A at 126 entries keeps its slot, and the next
      // one at 127 is demoted and opens a run behind the single entry
      send_events(2);
      decided_idle(1);
      decided_crossing(1, cmd_frame(1, 0, 0));
      decided_idle(1);
      check("slotted at 126 entries", model.event_queue[$].busy, 0);
      check("slotted L1A found 126 entries", model.event_queue[$].entries_in_use, 126);
      check("still three demoted", model.demoted, 3);
      decided_crossing(1, cmd_frame(1, 0, 0));
      decided_idle(1);
      check("demoted behind a single entry", model.demoted, 4);
      check("run opened behind a single entry", model.event_queue[$].run_form, 0);
      check("entries full again", model.entries.size(), 128);
    end

    // The 16th run after an ECR finds no entry: the L1A joins the tail run
    // and is sent with L1ID_NA and L1ID 0, and sets RUN_LOST. The members
    // that joined before keep their L1IDs. The next L1A, whose L1ID would
    // follow the run's last one, joins the same way.
    model.reset();
    model.event_queue.delete();
    cycle += 1000;
    idle(2);
    repeat (120) decided_crossing(1, cmd_frame(1, 0, 0));
    repeat (15) begin
      decided_crossing(1, cmd_frame(0, 0, 1));
      decided_crossing(1, cmd_frame(1, 0, 0));
    end
    decided_idle(1);
    check("all entries without RUN_LOST", model.run_lost, 0);
    decided_crossing(1, cmd_frame(0, 0, 1));
    decided_crossing(1, cmd_frame(1, 0, 0));
    decided_idle(1);
    check("RUN_LOST with no entry left", model.run_lost, 1);
    check("lost L1A header 0", model.event_queue[$].words[0], 32'hA800_0000);
    check("lost L1A header 1", model.event_queue[$].words[1], 32'hBC00_0000);
    check("lost L1A trailer", model.event_queue[$].words[2], 32'hE000_0003);
    check("lost L1A keeps its own L1ID", model.event_queue[$].l1id, 0);
    check("first of the flagged run header 0", model.event_queue[$-1].words[0], 32'hA000_0000);
    check("first of the flagged run keeps its L1ID", model.event_queue[$-1].l1id_na, 0);
    check("first of the flagged run opened it", model.event_queue[$-1].run_form, 0);
    check("first of the flagged run trailer", model.event_queue[$-1].words[2], 32'hE000_0003);
    check("run before the flagged one header 0", model.event_queue[$-2].words[0], 32'hA000_0000);
    check("run before the flagged one not flagged", model.event_queue[$-2].l1id_na, 0);
    decided_crossing(1, cmd_frame(1, 0, 0));
    decided_idle(1);
    check("L1A after the lost one header 0", model.event_queue[$].words[0], 32'hA800_0000);
    check("L1A after the lost one in the run", model.event_queue[$].run_form, 1);
    check("L1A after the lost one trailer", model.event_queue[$].words[2], 32'hE000_0003);
    check("no open outcome", model.warnings.size(), 0);

    // -----------------------------------------------------------------------
    // Streaming from reset, enabled at a BCR boundary B
    // -----------------------------------------------------------------------
    model.reset();
    model.event_queue.delete();
    cycle += 1000;
    idle(2);
    void'(model.read_register(A_VERSION, value));
    check("version", value, 16'h0150);
    void'(model.read_register(A_STREAM_SLOTS, value));
    check("stream slots at reset", value, 8);
    void'(model.read_register(A_FRAME_NUM_LO, value));
    check("frame number at reset", value, 0);
    fc_write(A_STREAM_SLOTS, 16'd20);    // clamped to 16
    check("stream slots clamp", model.cfg.range_err_cnt, 1);
    void'(model.read_register(A_STREAM_SLOTS, value));
    check("stream slots clamped", value, 16);
    fc_write(A_STREAM_SLOTS, 16'd1);
    fc_write(A_STREAM_EN, 16'h0003);     // bit 0 only
    fc_write(A_L1_LATENCY, 16'd16);
    fc_write(A_CMD, 16'h0001);
    void'(model.read_register(A_STREAM_EN, value));
    check("stream enable shadow", value, 1);
    decided_crossing(1, cmd_frame(0, 1, 0));
    begin
      longint b;
      b = model.xing + 1;

      // Frame 0, crossings B to B+3, a hit in B+2, released in B+16
      decided_idle(2);
      vec[3][13:12] = 2'b11;
      decided_crossing();
      check("frame opened at the boundary", model.frame_first, b);
      while (model.xing < b + 15) decided_crossing();
      check("frame 0 not before B+16", model.event_queue.size(), 0);
      decided_crossing();
      check("frame 0 released", model.event_queue.size(), 1);
      check("next frame number", model.frame_counter, 1);
      e = model.event_queue[0];
      check("frame 0 size", e.words.size(), 5);
      check("frame 0 header 0", e.words[0], 32'h9000_0000);
      check("frame 0 header 1", e.words[1], 32'hD000_4000);
      check("frame 0 crossing word", e.words[2], 32'hC400_1002);
      check("frame 0 hit word", e.words[3], 32'h8003_0C02);
      check("frame 0 trailer", e.words[4], 32'hE000_0005);

      // Frame 1 (B+20) finds the one frame slot held and is lost
      while (model.xing < b + 20) decided_crossing();
      check("frame 1 lost", model.stream_lost_cnt, 1);
      check("frame 1 lost at the cap", model.lost_at_cap, 1);
      check("frame 1 sends nothing", model.event_queue.size(), 1);
      send_events(1);

      // Frame 2 (B+24) takes the slot freed by frame 0 and carries LOST
      while (model.xing < b + 24) decided_crossing();
      check("frame 2 kept", model.event_queue.size(), 1);
      e = model.event_queue[0];
      check("frame 2 header 0", e.words[0], 32'h9000_0002);
      check("frame 2 header 1", e.words[1], 32'hD800_4008);
      check("frame 2 trailer", e.words[2], 32'hE002_0003);

      // A BCR at BCID 25 ends the frame of B+24 after two crossings. Frames
      // 3 to 5 are lost behind frame 2, which leaves before frame 6
      decided_crossing(1, cmd_frame(0, 1, 0));
      check("bcid before the early BCR", model.bcid(model.xing), 25);
      while (model.xing < b + 37) decided_crossing();
      check("lost behind frame 2", model.stream_lost_cnt, 4);
      send_events(1);
      decided_crossing();
      e = model.event_queue[$];
      check("short frame header 0", e.words[0], 32'h9000_0006);
      check("short frame header 1", e.words[1], 32'hD800_2018);
      check("orbit errors", model.orbit_err_cnt, 1);

      // L1As in 120 crossings: frames are lost at the cap while the short
      // frame holds the slot, and the L1As fill the other 15 slots
      repeat (120) decided_crossing(1, cmd_frame(1, 0, 0));
      check("requests waiting", model.requests_waiting(), 121);
      check("busy L1As", model.busy_event_cnt, 105);

      // The first three events leave: one slot is free, but 118 requests wait
      send_events(3);
      decided_idle(4);
      check("lost at the limit", model.lost_at_limit, 1);
      send_events(7);
      decided_idle(4);
      e = model.event_queue[$];
      check("frame after the limit", e.frame, 1);
      check("frame after the limit carries LOST", e.words[1][27], 1);
      void'(model.read_register(A_STREAM_LOST_CNT, value));
      check("lost count unknown while streaming", model.stream_pending(), 1);

      // Stream request and L1A released in one crossing: the frame first
      while (model.stream_closed.size() == 0 || model.stream_closed[0].release_xing != model.xing + 1)
        decided_crossing();
      send_events(model.event_queue.size());
      decided_crossing(1, cmd_frame(1, 0, 0));
      check("frame and event of one crossing", model.event_queue.size(), 2);
      check("frame first", model.event_queue[0].frame, 1);
      check("event second", model.event_queue[1].frame, 0);
      check("frame and event crossing", model.event_queue[1].release_xing, model.event_queue[0].release_xing);
      send_events(2);
    end

    // Streaming off at the next boundary; the counters then read quietly
    fc_write(A_STREAM_EN, 16'h0000);
    fc_write(A_CMD, 16'h0001);
    decided_crossing(1, cmd_frame(0, 1, 0));
    while (model.stream_pending()) begin
      decided_crossing();
      send_events(model.event_queue.size());
    end
    void'(model.read_register(A_FRAME_NUM_LO, value));
    check("frames released", value, model.frames_total + model.frames_lost);
    void'(model.read_register(A_STREAM_LOST_CNT, value));
    check("lost count", value, model.frames_lost);
    idle(SLOT_QUIET / PHASES + 2);
    check("READOUT_STATUS known once the slots are quiet", model.read_register(A_READOUT_STATUS, value), 1);
    check("sticky STREAM_LOST", value[2], 1);

    // -----------------------------------------------------------------------
    // Drift tracking, worked by hand from reset with four boards
    // -----------------------------------------------------------------------
    model.reset();
    model.event_queue.delete();
    cycle += 1000;
    idle(2);

    // Reset values and ranges of the settings
    begin
      bit [15:0] reset_values[8] = '{0, 3500, 1, 10, 0, 2, 1, 4};
      for (int i = 0; i < 8; i++) begin
        void'(model.read_register(A_DRIFT_EN + i, value));
        check($sformatf("drift setting %0d at reset", i), value, reset_values[i]);
      end
    end
    fc_write(A_GAP_BCID, 16'd100);          // clamped to 3444
    void'(model.read_register(A_GAP_BCID, value));
    check("gap bcid low clamp", value, 3444);
    fc_write(A_GAP_BCID, 16'hFFFF);         // 4095, clamped to 3563
    void'(model.read_register(A_GAP_BCID, value));
    check("gap bcid high clamp", value, 3563);
    fc_write(A_DRIFT_PERIOD, 16'd0);        // clamped to 1
    fc_write(A_DRIFT_TARGET, 16'd40);       // refused
    fc_write(A_DRIFT_AVG, 16'd7);           // clamped to 4
    fc_write(A_DRIFT_THRESHOLD, 16'd0);     // clamped to 1
    fc_write(A_DRIFT_CAPTURE, 16'h001F);    // 15
    fc_write(A_DRIFT_XING, 16'h003F);       // 31
    check("drift range errors", model.cfg.range_err_cnt, 6);
    void'(model.read_register(A_DRIFT_TARGET, value));
    check("target refused", value, 0);
    void'(model.read_register(A_DRIFT_AVG, value));
    check("average clamped", value, 4);
    void'(model.read_register(A_DRIFT_CAPTURE, value));
    check("capture masked", value, 15);
    void'(model.read_register(A_DRIFT_XING, value));
    check("crossing masked", value, 31);

    // Board 0 pulsed at coarse 1, fine 5, width 4; D = 2, every sample
    // decides, threshold 1, capture 4
    fc_write(A_TP_BOARD_MASK, 16'h0001);
    fc_write(A_TP_DELAY, 16'h0105);
    fc_write(A_TP_WIDTH, 16'd4);
    fc_write(A_GAP_BCID, 16'd3500);
    fc_write(A_DRIFT_XING, 16'd2);
    fc_write(A_DRIFT_AVG, 16'd0);
    fc_write(A_DRIFT_CAPTURE, 16'd4);
    fc_write(A_DRIFT_EN, 16'd1);
    fc_write(A_CMD, 16'h0001);
    crossing(1, cmd_frame(0, 1, 0));
    crossing();
    check("enabling boundary", model.bcid(model.xing), 0);
    check("enabling commit", model.drift.enables, 1);
    check("gap mask latched", model.drift.gap_mask, 16'h0001);

    // Later TP settings leave the gap pulse alone. Their commit comes at
    // the boundary of the first pulse's moves.
    fc_write(A_TP_DELAY, 16'h0000);
    fc_write(A_TP_WIDTH, 16'd9);
    fc_write(A_CMD, 16'h0001);
    while (model.bcid(model.xing) != 3499) crossing();
    begin
      longint g;
      g = model.xing + 1;
      crossing();
      check("gap pulse fired", model.drift.sent_cnt, 1);
      check("gap busy window", model.tp_busy_until, g + 10);
      check("gap strobe start", model.tp_start[0][$], 40 * (g + 2) + 5);
      check("gap strobe end", model.tp_end[0][$], 40 * (g + 2) + 9);
      check("gap strobe word", model.tp_word(0, g + 2, 1), 4'b1110);
      check("board 1 not pulsed", model.tp_start[1].size(), 0);

      // Channel 0: e = +3. Channel 1: e = -1 in G+D-1 and +40 in G+D+1.
      // Channel 2: e = +30 only. Channel 3: -3 and +3, the earlier counts.
      // Channel 16 lies on a board outside the mask.
      vec[1][39] = 1;
      vec[3][37] = 1;
      crossing();
      vec[0][3]  = 1;
      vec[2][30] = 1;
      vec[3][3]  = 1;
      vec[16][0] = 1;
      crossing();
      vec[1][0] = 1;
      crossing();
      idle(5);
      check("samples", model.drift.samples, 3);
      check("rejected", model.drift.rej_cnt, 3);
      check("decisions", model.drift.decisions, 3);
      check("move down on channel 0", model.drift.waiting_dn[0], 1);
      check("move up on channel 1", model.drift.waiting_up[1], 1);
      check("no move on channel 2", model.drift.waiting_up[2] | model.drift.waiting_dn[2], 0);
      check("move up on channel 3", model.drift.waiting_up[3], 1);
      check("moves waiting", model.drift.pending, 1);
      check("ready 40 cycles after (G+D+5,0)", model.drift.ready_cycle, cycle - 10 * 2 + 40);

      // Channel 3 is written, so its move is dropped and the commit gives
      // it the software value
      fc_write(A_CH_CFG + 3, 16'h0005);
      while (model.bcid(model.xing) != 0) crossing();
      check("commit at the moves' boundary", model.cfg.commit_cnt, 2);
      check("move on the committed value", model.drift.commit_meets, 1);
      check("refused at coarse 0", model.drift.refused_cnt, 1);
      check("applied", model.drift.applied_cnt, 1);
      check("dropped", model.drift.dropped_cnt, 1);
      check("channel 1 active", model.cfg.at(model.xing).get(A_CH_CFG + 1), 16'h0001);
      check("channel 1 shadow", model.cfg.shadow.get(A_CH_CFG + 1), 16'h0001);
      check("channel 3 active", model.cfg.at(model.xing).get(A_CH_CFG + 3), 16'h0005);
      check("channel 3 shadow", model.cfg.shadow.get(A_CH_CFG + 3), 16'h0005);
      check("channel 0 active", model.cfg.at(model.xing).get(A_CH_CFG), 16'h0000);
      void'(model.read_register(A_DRIFT_NET + 1, value));
      check("net of channel 1", value, 16'h0001);
      void'(model.read_register(A_DRIFT_STATUS, value));
      check("MOVE_REFUSED", value, 1);
      check("gap width kept", model.drift.gap_width, 4);
    end

    // A TP five crossings ahead keeps the generator busy through G
    begin
      bit [10:0] d;
      d = '0;
      d[FC_TP] = 1;
      while (model.bcid(model.xing) != 3494) crossing();
      crossing(1, ctc_frame_code::encode(d));
      while (model.bcid(model.xing) != 3500) crossing();
      check("skipped while busy", model.drift.skip_cnt, 1);
      check("busy skip", model.drift.skipped_busy, 1);
    end

    // Too late for D: 3530 + 31 + 9 passes 3563. Channel 5 at coarse 2,
    // fine 3 for the next pulse.
    fc_write(A_GAP_BCID, 16'd3530);
    fc_write(A_DRIFT_XING, 16'd31);
    fc_write(A_CH_CFG + 5, 16'h0203);
    fc_write(A_CMD, 16'h0001);
    while (model.bcid(model.xing) != 3530) crossing();
    check("skipped late", model.drift.skipped_late, 1);
    check("sent before the limit", model.drift.sent_cnt, 1);

    // At the limit: 3523 + 31 + 9 = 3563 fires. Channel 5 sees e = +4, so
    // its move meets a commit of ROAD_WIDTH and lands on the committed value
    fc_write(A_GAP_BCID, 16'd3523);
    fc_write(A_CMD, 16'h0001);
    while (model.bcid(model.xing) != 3523) crossing();
    check("fired at the limit", model.drift.sent_cnt, 2);
    fc_write(A_ROAD_WIDTH, 16'd2);
    fc_write(A_CMD, 16'h0001);
    while (model.bcid(model.xing) != 3523 + 28) crossing();
    vec[5][1] = 1;
    crossing();
    while (model.bcid(model.xing) != 0) crossing();
    check("move on a commit", model.drift.commit_meets, 2);
    check("channel 5 moved down", model.cfg.at(model.xing).get(A_CH_CFG + 5), 16'h0202);
    check("road width committed", model.cfg.at(model.xing).road_width(), 2);
    void'(model.read_register(A_DRIFT_NET + 5, value));
    check("net of channel 5", value, 16'hFFFF);

    // A BCR boundary in G+6 voids the next pulse
    while (model.bcid(model.xing) != 3523 + 4) crossing();
    crossing(1, cmd_frame(0, 1, 0));
    crossing();
    check("BCR boundary", model.bcid(model.xing), 0);
    idle(40);
    check("void by boundary", model.drift.void_cnt, 1);

    // Irregular strobes: G+D-21 voids, G+D-22 does not
    while (model.bcid(model.xing) != 3523) crossing();
    model.note_strobe_error(model.xing + 10);
    idle(40);
    check("void by strobe", model.drift.void_cnt, 2);
    while (model.bcid(model.xing) != 3523) crossing();
    model.note_strobe_error(model.xing + 9);
    idle(40);
    check("strobe before the window", model.drift.void_cnt, 2);
    check("sent in all", model.drift.sent_cnt, 5);

    // A gap crossing past 3538 could put hits after the gap, whatever D
    fc_write(A_GAP_BCID, 16'd3539);
    fc_write(A_DRIFT_XING, 16'd0);
    fc_write(A_CMD, 16'h0001);
    while (model.cfg.at(model.xing).gap_bcid() != 3539) crossing();
    while (model.bcid(model.xing) != 3539) crossing();
    check("skipped at the hit limit", model.drift.skipped_hit_limit, 1);
    check("skips in all", model.drift.skip_cnt, 3);

    // A clear leaves DRIFT_NET, an enabling commit clears it
    fc_write(A_CMD, 16'h0008);
    check("cleared sent count", model.drift.sent_cnt, 0);
    check("cleared MOVE_REFUSED", model.drift.move_refused, 0);
    check("net kept by the clear", model.drift.net[1], 1);
    fc_write(A_DRIFT_EN, 16'd0);
    fc_write(A_CMD, 16'h0001);
    crossing(1, cmd_frame(0, 1, 0));
    idle(20);
    fc_write(A_DRIFT_EN, 16'd1);
    fc_write(A_CMD, 16'h0001);
    crossing(1, cmd_frame(0, 1, 0));
    crossing();
    check("second enabling commit", model.drift.enables, 2);
    check("net cleared", model.drift.net[1], 0);


    // -----------------------------------------------------------------------
    // Failover, worked by hand from the defaults: enable 1, primary A,
    // limit 16
    // -----------------------------------------------------------------------
    fm    = new(N_BOARDS);
    fvec  = new[N_CH];
    fcycle = 100;
    check("status after reset", fm.failover_status(), 16'h000E);

    // Crossings 0 to 2: one L1A, both idle, then an L1A on both after
    // different frames, which is an agreement
    pair(1, L1A, 0, 0);
    check("X0 clean active", last_step().choice, CHOICE_CLEAN_ACTIVE);
    check("X0 B missing", last_step().kind[1], FRAME_MISSING);
    pair_idle(1);
    pair(1, L1A, 1, L1A);
    check("X2 agreement", last_step().agree, 1);
    check("X2 trusted", fm.failover_status(), 16'h001E);

    // 3: A stuck at 1 (double), B clean: substitution
    pair(1, 16'hFFFF, 1, L1A);
    check("X3 A double", last_step().kind[0], FRAME_DOUBLE);
    check("X3 clean standby", last_step().choice, CHOICE_CLEAN_STANDBY);
    check("X3 substitution", last_step().subst, 1);
    check("X3 from B", last_step().used_b, 1);
    // 4: clean standby before corrected active
    pair(1, L1A ^ 16'h0100, 1, L1A);
    check("X4 clean standby", last_step().choice, CHOICE_CLEAN_STANDBY);
    // 5: clean active, B corrected idle
    pair(1, IDLE, 1, IDLE ^ 16'h0004);
    check("X5 clean active", last_step().choice, CHOICE_CLEAN_ACTIVE);
    check("X5 no mismatch", last_step().mismatch, 0);
    // 6: both corrected
    pair(1, L1A ^ 16'h8000, 1, L1A ^ 16'h0001);
    check("X6 corrected active", last_step().choice, CHOICE_CORR_ACTIVE);
    check("X6 data", last_step().used_data, 11'h001);
    // 7: A missing, B corrected
    pair(0, 0, 1, L1A ^ 16'h0040);
    check("X7 corrected standby", last_step().choice, CHOICE_CORR_STANDBY);
    check("X7 substitution", last_step().subst, 1);
    // 8: nothing, 9: A stuck at 0 and B missing
    pair(0, 0, 0, 0);
    check("X8 no frame", last_step().choice, CHOICE_NONE);
    check("X8 no double", last_step().none_dbe, 0);
    pair(1, 16'h0000, 0, 0);
    check("X9 double, nothing used", last_step().none_dbe, 1);

    // 10: idle against an L1A is a mismatch; 11: A's L1A equals B's
    // previous frame, so OFFSET; 12: a TP on both after different frames
    pair(1, IDLE, 1, L1A);
    check("X10 mismatch", last_step().mismatch, 1);
    check("X10 no offset", last_step().offset_set, 0);
    check("X10 untrusted", fm.fo_trusted, 0);
    pair(1, L1A, 1, data_frame(11'h004));
    check("X11 offset set", last_step().offset_set, 1);
    check("X11 status", fm.failover_status(), 16'h002E);
    pair(1, data_frame(11'h008), 1, data_frame(11'h008));
    check("X12 agreement", last_step().agree, 1);
    check("X12 status", fm.failover_status(), 16'h001E);

    // Counts of crossings 0 to 12
    check("A_MISS_CNT", fm.fo_miss_cnt[0], 2);
    check("A_SBE_CNT", fm.fo_sbe_cnt[0], 2);
    check("A_DBE_CNT", fm.fo_dbe_cnt[0], 2);
    check("B_MISS_CNT", fm.fo_miss_cnt[1], 3);
    check("B_SBE_CNT", fm.fo_sbe_cnt[1], 3);
    check("B_DBE_CNT", fm.fo_dbe_cnt[1], 0);
    check("SUBST_CNT", fm.fo_subst_cnt, 3);
    check("MISMATCH_CNT", fm.fo_mismatch_cnt, 2);
    check("SWITCH_CNT", fm.fo_switch_cnt, 0);
    check("FRAME_SBE_CNT", fm.frame_sbe_cnt, 2);
    check("FRAME_DBE_CNT", fm.frame_dbe_cnt, 1);

    // A clear completed in phase 1 of crossing 14, heard of after 15: the
    // steps of 14 and 15 still count, and the state stays
    pair_idle(3, 1, 0);
    fm.i2c_write(A_CMD, 16'h0008, fcycle - 2 * PHASES + 1, fcycle - 2 * PHASES + 1);
    check("B_MISS_CNT after a late clear", fm.fo_miss_cnt[1], 2);
    check("A_MISS_CNT after a late clear", fm.fo_miss_cnt[0], 0);
    check("SUBST_CNT after a late clear", fm.fo_subst_cnt, 0);
    check("FRAME_DBE_CNT after a late clear", fm.frame_dbe_cnt, 0);
    check("status kept by the clear", fm.failover_status(), 16'h001E);

    // -----------------------------------------------------------------------
    // Health, switch and commits on a fresh model
    // -----------------------------------------------------------------------
    fm = new(N_BOARDS);
    fcycle = 100;
    pair_idle(20);

    // A missing from Y0: down after Y15, when B takes over
    pair_idle(15, 0, 1);
    check("A up after 15 bad", fm.fo_up[0], 1);
    check("A active after 15 bad", fm.fo_active, 0);
    check("Y5 nothing used", fm.fo_steps[fm.fo_steps.size() - 10].choice, CHOICE_NONE);
    pair_idle(1, 0, 1);
    check("switch after 16 bad", fm.fo_active, 1);
    check("status after the switch", fm.failover_status(), 16'h0015);
    check("switch count", fm.fo_switch_cnt, 1);
    check("change logged", fm.fo_changes.size(), 1);
    check("change crossing", fm.fo_changes[0].xing, 35);
    check("change by switch", fm.fo_changes[0].by_commit, 0);
    check("runs restart", fm.fo_bad_run[0], 0);

    // A back up after 16 clean crossings
    pair_idle(15);
    check("A down after 15 clean", fm.fo_up[0], 0);
    pair_idle(1);
    check("A up after 16 clean", fm.failover_status(), 16'h0017);

    // Commit of primary B while B is active: nothing moves
    pair_write(A_FCMD_PRIMARY, 16'h0001);
    pair_write(A_CMD, 16'h0001);
    pair(1, data_frame(11'h002), 1, data_frame(11'h002));
    pair_idle(1);
    check("commit step", last_step().commit, 1);
    check("commit onto the active input", last_step().commit_moved, 0);
    check("still B", fm.fo_active, 1);

    // Commit of primary A with A up: moved
    pair_write(A_FCMD_PRIMARY, 16'h0000);
    pair_write(A_CMD, 16'h0001);
    pair(1, data_frame(11'h002), 1, data_frame(11'h002));
    pair_idle(1);
    check("commit moves to A", last_step().commit_moved, 1);
    check("A active", fm.fo_active, 0);
    check("switch count after the commit", fm.fo_switch_cnt, 2);
    check("change by commit", fm.fo_changes[1].by_commit, 1);

    // B down, then a commit of primary B is refused
    pair_idle(16, 1, 0);
    check("B down", fm.fo_up[1], 0);
    pair_write(A_FCMD_PRIMARY, 16'h0001, 0);
    pair_write(A_CMD, 16'h0001, 0);
    pair(1, data_frame(11'h002), 0, 0);
    pair_idle(1, 1, 0);
    check("commit refused onto a down input", last_step().commit_refused, 1);
    check("status after the refused commit", fm.failover_status(), 16'h001A);

    // B up again, then primary A committed at the boundary in which A goes
    // down: the commit wins, and the switch follows a crossing later. The
    // BCR of the boundary comes from B alone, as a substitution.
    pair_idle(16);
    pair_write(A_FCMD_PRIMARY, 16'h0000);
    pair_write(A_CMD, 16'h0001);
    pair_idle(14, 0, 1);
    pair(0, 0, 1, data_frame(11'h002));
    check("BCR from B", last_step().subst, 1);
    pair_idle(1, 0, 1);
    check("commit step with A down", last_step().commit, 1);
    check("switch blocked", last_step().switch_blocked, 1);
    check("A still active", fm.fo_active, 0);
    check("A down", fm.fo_up[0], 0);
    pair_idle(1, 0, 1);
    check("switch a crossing later", last_step().switched, 1);
    check("B active", fm.fo_active, 1);

    // A fast-command clear zeroes the counters and keeps the state
    value = fm.failover_status();
    pair_write(A_CMD, 16'h0008);
    check("switch count cleared", fm.fo_switch_cnt, 0);
    check("state kept", fm.failover_status(), value);

    // Register ranges
    void'(fm.cfg.write_static(A_FAILOVER_LIMIT, 16'h0000));
    check("limit clamped to 1", fm.cfg.shadow.get(A_FAILOVER_LIMIT), 1);
    void'(fm.cfg.write_static(A_FAILOVER_LIMIT, 16'h012C));
    check("limit reserved bits", fm.cfg.shadow.get(A_FAILOVER_LIMIT), 16'h002C);
    void'(fm.cfg.write_static(A_FAILOVER_EN, 16'hFFFE));
    check("enable reserved bits", fm.cfg.shadow.get(A_FAILOVER_EN), 0);
    check("range errors", fm.cfg.range_err_cnt, 1);
    foreach (fm.warnings[i]) $error("failover model warning: %s", fm.warnings[i]);

    // B seen one crossing late sets OFFSET, which holds A active while A
    // goes down; the agreement that clears it switches in its own step
    fm = new(N_BOARDS);
    fcycle = 100;
    pair_idle(20);
    pair(1, L1A, 1, IDLE);
    pair(1, IDLE, 1, L1A);
    check("late B sets OFFSET", last_step().offset_set, 1);
    pair_idle(16, 0, 1);
    check("A down", fm.fo_up[0], 0);
    check("no switch while OFFSET", fm.fo_active, 0);
    check("status with OFFSET", fm.failover_status(), 16'h002C);
    pair_idle(1);
    check("still no switch", fm.fo_active, 0);
    pair(1, L1A, 1, L1A);
    check("agreement clears OFFSET", last_step().next_offset, 0);
    check("switch in the agreeing step", last_step().switched, 1);
    check("B active after the agreement", fm.fo_active, 1);
    foreach (fm.warnings[i]) $error("failover model warning: %s", fm.warnings[i]);


    // -----------------------------------------------------------------------
    // Noise monitor, worked by hand from section 17: quiet window BCID 100
    // to 102, intervals of one orbit, threshold 2, room for one bit
    // -----------------------------------------------------------------------
    nm     = new(N_BOARDS);
    nvec   = new[N_CH];
    ncycle = 100;
    nstep();
    check("interval 0 at reset", nm.noise.interval, 0);
    check("noise status at reset", nm.noise_status(), 0);
    nwrite(A_NOISE_FIRST, 16'd100);
    nwrite(A_NOISE_LAST, 16'd102);
    nwrite(A_NOISE_PERIOD, 16'd0);
    nwrite(A_NOISE_THRESHOLD, 16'd2);
    nwrite(A_NOISE_AUTOMASK, 16'd1);
    nwrite(A_NOISE_LIMIT, 16'd1);
    nwrite(A_CMD, 16'h0001);

    // B0 at crossing 3564: the commit cuts interval 0, which the empty bank
    // takes
    nstep_to_bcid(0);
    nstep();
    check("B0 crossing", nm.xing, 3564);
    check("interval 0 cut by the commit", nm.noise.intervals[0].ended_by, NOISE_CUT_COMMIT);
    check("interval 0 one boundary", nm.noise.intervals[0].boundaries, 1);
    check("bank takes interval 0", nm.noise.bank_valid, 1);
    check("bank cut", nm.noise.bank_cut, 1);
    check("cut count", nm.noise.cut_cnt, 1);
    check("no decision of a cut interval", nm.noise.decisions.size(), 0);
    check("interval 1 in progress", nm.noise.interval, 1);
    nstep();
    nwrite(A_CMD, 16'h0010);
    check("release", nm.noise.bank_valid, 0);

    // Interval 1: channel 5 has two edges in one word of BCID 100 and one
    // at the last bin of 102, channel 6 two, channel 7 three; the edges of
    // BCIDs 99 and 103 are outside the window
    nstep_to_bcid(99);
    nvec[5] = 40'h100;
    nvec[7] = 40'h1;
    nstep();
    nvec[5] = 40'h5;
    nstep();
    nvec[6] = 40'h11;
    nvec[7] = 40'h11;
    nstep();
    nvec[5] = 40'h80_0000_0000;
    nvec[7] = 40'h10_0000;
    nstep();
    nvec[5] = 40'h401;
    nvec[6] = 40'h10;
    nstep();
    check("channel 5 quiet edges", nm.noise.count[5], 3);
    check("channel 6 quiet edges", nm.noise.count[6], 2);
    check("channel 7 quiet edges", nm.noise.count[7], 3);
    check("channel 5 edges in all", nm.noise.edges_counted[5], 5);
    check("quiet crossings, 103 of them in interval 0", nm.noise.quiet_xings, 106);

    // B1: the bank takes interval 1, and the decision masks channel 5 (the
    // lower one) and flags channel 7
    nstep_to_bcid(0);
    nstep();
    check("interval 1 ended by its length", nm.noise.intervals[1].ended_by, NOISE_END_LENGTH);
    check("bank number", nm.noise.bank_num, 1);
    check("bank of channel 5", nm.noise.bank[5], 3);
    check("bank of channel 6", nm.noise.bank[6], 2);
    check("bank not cut", nm.noise.bank_cut, 0);
    check("one decision", nm.noise.decisions.size(), 1);
    d = nm.noise.decisions[0];
    check("room of one", d.room, 1);
    check("two noisy", d.noisy.size(), 2);
    check("channel 5 masked", (d.masked.size() == 1) ? d.masked[0] : -1, 5);
    check("channel 7 flagged", (d.flagged.size() == 1) ? d.flagged[0] : -1, 7);
    check("flags wait for (E,0) + 1,024", nm.noise.flag_cnt, 0);
    check("no mask before B2", nm.noise.auto_mask[5], 0);
    b1_cycle = nm.xing_cycle;

    // Software clears channel 5 before B2, where the decision sets it: the
    // clear acts first, so the channel ends masked
    nstep();
    nwrite(A_AUTO_MASK, 16'h0020);
    check("clear waiting", nm.noise.pending_clear[5], 1);
    repeat (100) nstep();
    check("flags not yet at (E,0) + 1,010", nm.noise.flag_cnt, 0);
    nstep();
    check("flag count from (E,0) + 1,024", nm.noise.flag_cnt, 1);
    check("channel 7 flagged bit", nm.noise.flagged[7], 1);
    check("waiting and limit hit", nm.noise_status(), 16'h000D);
    check("DECISION_WAITING shown in its cycle",
          nm.drift_read_ok(A_NOISE_STATUS, 16'h000D, b1_cycle + 1024, b1_cycle + 1024, value), 1);
    check("not before it", nm.drift_read_ok(A_NOISE_STATUS, 16'h000D, b1_cycle + 1023, b1_cycle + 1023, value), 0);

    // B2 applies the decision; interval 2 had no edges, so its decision
    // masks nothing
    nstep_to_bcid(0);
    nstep();
    b2_cycle = nm.xing_cycle;
    check("decision applied at B2", d.apply_xing, nm.xing);
    check("channel 5 masked at B2", nm.noise.auto_mask[5], 1);
    check("mask count", nm.noise.mask_cnt, 1);
    check("clears done", nm.noise.pending_clear[5], 0);
    check("mask in force from B2", nm.masked_at(5, nm.xing), 1);
    check("not before B2", nm.masked_at(5, nm.xing - 1), 0);
    check("AUTO_MASK reads from (B,0) + 2", nm.drift_read_ok(A_AUTO_MASK, 16'h0020, b2_cycle + 2, b2_cycle + 2, value), 1);
    check("old value at (B,0) + 1", nm.drift_read_ok(A_AUTO_MASK, 16'h0000, b2_cycle + 1, b2_cycle + 1, value), 1);
    found = 0;
    foreach (nm.noise.cover_log[i]) if (nm.noise.cover_log[i] == NOISE_COV_CLEAR_AND_SET) found = 1;
    check("clear and set logged", found, 1);
    check("bank held at B2", nm.noise.skip_cnt, 1);
    check("bank still interval 1", nm.noise.bank_num, 1);
    check("empty decision of interval 2", nm.noise.decisions[1].noisy.size(), 0);

    // The mask removes channel 5's hits; channel 4 still makes them
    pushed = nm.hits_pushed;
    nvec[5] = 40'hF0;
    nstep();
    check("masked channel makes no hit", nm.hits_pushed, pushed);
    nvec[4] = 40'hF0;
    nstep();
    check("unmasked channel makes a hit", nm.hits_pushed, pushed + 1);

    // Interval 3: a TP released at BCID 83 keeps the generator busy in
    // phase 0 of 84 to 93, so 100 and 101 are not quiet and 102 is
    nstep_to_bcid(83);
    nstep(1, ctc_frame_code::encode(11'h008));
    check("TP busy window", nm.tp_busy_until, nm.xing + 10);
    nstep_to_bcid(100);
    nvec[5] = 40'h1;
    nstep();
    nvec[5] = 40'h1;
    nstep();
    check("busy margin keeps 101 out", nm.noise.count[5], 0);
    nvec[5] = 40'h1;
    nvec[9] = 40'h1_0101;
    nstep();
    check("102 quiet after the margin", nm.noise.count[5], 1);
    check("channel 9 three edges", nm.noise.count[9], 3);

    // B3: the decision of interval 3 has no room left, so channel 9 is
    // flagged; channel 5 stayed under the threshold
    nstep_to_bcid(0);
    nstep();
    b3_cycle = nm.xing_cycle;
    d = nm.noise.decisions[2];
    check("third decision room", d.room, 0);
    check("channel 9 flagged", (d.flagged.size() == 1) ? d.flagged[0] : -1, 9);
    check("channel 5 not noisy at the busy margin", d.noisy.size(), 1);
    check("bank held at B3", nm.noise.skip_cnt, 2);

    // A BCR makes a boundary 21 crossings after B3 while that decision
    // waits: interval 4 is cut and decides nothing
    repeat (18) nstep();
    nstep(1, cmd_frame(0, 1, 0));
    while (nm.bcid(nm.xing) != 0) nstep();
    check("boundary by the BCR", nm.xing_cycle - b3_cycle < NOISE_DECIDE, 1);
    check("interval 4 cut by the waiting decision", nm.noise.intervals[4].ended_by, NOISE_CUT_WAITING);
    check("cut count 2", nm.noise.cut_cnt, 2);
    check("still three decisions", nm.noise.decisions.size(), 3);
    check("third decision still waiting", d.apply_xing, -1);
    check("skipped three times", nm.noise.skip_cnt, 3);

    // The next boundary applies it; interval 5 ends by its length
    nstep();
    nstep_to_bcid(0);
    nstep();
    check("third decision applied", d.apply_xing, nm.xing);
    check("interval 5 by its length", nm.noise.intervals[5].ended_by, NOISE_END_LENGTH);
    check("fourth decision", nm.noise.decisions.size(), 4);

    // Register reads once the values have stood for a read's length
    repeat (3300) nstep();
    check("NOISE_STATUS stable", nm.read_register(A_NOISE_STATUS, value), 1);
    check("NOISE_STATUS", value, 16'h000D);
    void'(nm.read_register(A_NOISE_INTERVAL, value));
    check("NOISE_INTERVAL", value, 6);
    void'(nm.read_register(A_NOISE_SKIP_CNT, value));
    check("NOISE_SKIP_CNT", value, 4);
    void'(nm.read_register(A_NOISE_CUT_CNT, value));
    check("NOISE_CUT_CNT", value, 2);
    void'(nm.read_register(A_NOISE_MASK_CNT, value));
    check("NOISE_MASK_CNT", value, 1);
    void'(nm.read_register(A_NOISE_FLAG_CNT, value));
    check("NOISE_FLAG_CNT", value, 2);
    void'(nm.read_register(A_NOISE_FLAGGED, value));
    check("NOISE_FLAGGED[0]", value, 16'h0280);
    void'(nm.read_register(A_AUTO_MASK, value));
    check("AUTO_MASK[0]", value, 16'h0020);
    void'(nm.read_register(A_NOISE_COUNT + 7, value));
    check("NOISE_COUNT[7]", value, 3);
    void'(nm.read_register(A_NOISE_FLAGGED + N_BOARDS, value));
    check("reserved NOISE_FLAGGED word", value, 0);

    // CMD.CLEAR leaves the bank, the interval and AUTO_MASK alone
    nwrite(A_CMD, 16'h0008);
    check("flags cleared", nm.noise.flagged, 0);
    check("status after the clear", nm.noise_status(), 16'h0009);
    check("mask kept by the clear", nm.noise.auto_mask[5], 1);

    // -----------------------------------------------------------------------
    // Update cycles at an interval end E and a decision boundary B. The bank
    // is held, channel 5 masked, no decision has room.
    // -----------------------------------------------------------------------
    // E1: a clear completed in (E,0) + 6 lets NOISE_SKIP_CNT count, and NOISE_INTERVAL
    // changes from (E,0) + 8; DECISION_WAITING clears from (B,0) + 2
    nwrite(A_AUTO_MASK, 16'h0020);
    nstep_boundary(e1);
    number = nm.noise.interval;
    nwrite_at(A_CMD, 16'h0008, e1 + 6);
    check("clear completed in (E,0) + 6 keeps the skip", nm.noise.skip_cnt, 1);
    check("skip 0 after the clear", nshows(A_NOISE_SKIP_CNT, 0, e1 + 7), 1);
    check("skip 1 from (E,0) + 8", nshows(A_NOISE_SKIP_CNT, 1, e1 + 8), 1);
    check("skip not 1 in (E,0) + 7", nshows(A_NOISE_SKIP_CNT, 1, e1 + 7), 0);
    check("interval number from (E,0) + 8", nshows(A_NOISE_INTERVAL, number, e1 + 8), 1);
    check("old interval number in (E,0) + 7", nshows(A_NOISE_INTERVAL, number - 1, e1 + 7), 1);
    check("new number not in (E,0) + 7", nshows(A_NOISE_INTERVAL, number, e1 + 7), 0);
    check("waiting in (B,0) + 1", nshows(A_NOISE_STATUS, 16'h0009, e1 + 1), 1);
    check("waiting cleared from (B,0) + 2", nshows(A_NOISE_STATUS, 16'h0001, e1 + 2), 1);
    check("not cleared in (B,0) + 1", nshows(A_NOISE_STATUS, 16'h0001, e1 + 1), 0);
    check("channel 5 unmasked at E1", nm.noise.auto_mask[5], 0);

    // E2: channel 3 is noisy and gets the room; a clear completed in
    // (E,0) + 7 wipes the skip counted in that cycle
    nquiet_edges(3, 40'h1_0101);
    nstep_boundary(e2);
    nwrite_at(A_CMD, 16'h0008, e2 + 7);
    check("clear completed in (E,0) + 7 wipes the skip", nm.noise.skip_cnt, 0);
    check("skip 2 in (E,0) + 8", nshows(A_NOISE_SKIP_CNT, 2, e2 + 8), 1);
    check("skip 0 after the clear", nshows(A_NOISE_SKIP_CNT, 0, e2 + 11), 1);
    check("skip 2 gone after the clear", nshows(A_NOISE_SKIP_CNT, 2, e2 + 11), 0);
    check("channel 3 decided", (nm.noise.waiting != null && nm.noise.waiting.masked.size() == 1) ?
          nm.noise.waiting.masked[0] : -1, 3);
    nquiet_edges(6, 40'h11);
    repeat (200) nstep();
    nwrite(A_CMD, 16'h0010);
    check("bank released", nm.noise.bank_valid, 0);

    // E3: the bank takes the interval, channel 3's bit and NOISE_MASK_CNT
    // from (B,0) + 2; a release in (E,0) + 6 is ignored
    nstep_boundary(e3);
    number = nm.noise.bank_num;
    nwrite_at(A_CMD, 16'h0010, e3 + 6);
    check("release in (E,0) + 6 ignored", nm.noise.bank_valid, 1);
    check("mask count from (B,0) + 2", nshows(A_NOISE_MASK_CNT, 1, e3 + 2), 1);
    check("mask count 0 in (B,0) + 1", nshows(A_NOISE_MASK_CNT, 0, e3 + 1), 1);
    check("mask count not 1 in (B,0) + 1", nshows(A_NOISE_MASK_CNT, 1, e3 + 1), 0);
    check("status in (B,0) + 2", nshows(A_NOISE_STATUS, 16'h0000, e3 + 2), 1);
    check("bank status from (E,0) + 8", nshows(A_NOISE_STATUS, 16'h0001, e3 + 8), 1);
    check("no bank status in (E,0) + 7", nshows(A_NOISE_STATUS, 16'h0001, e3 + 7), 0);
    check("count from (E,0) + 8", nshows(A_NOISE_COUNT + 6, 2, e3 + 8), 1);
    check("count 0 in (E,0) + 7", nshows(A_NOISE_COUNT + 6, 0, e3 + 7), 1);
    check("bank number from (E,0) + 8", nshows(A_NOISE_BANK_NUM, number, e3 + 8), 1);
    check("old bank number in (E,0) + 7", nshows(A_NOISE_BANK_NUM, number, e3 + 7), 0);
    nquiet_edges(6, 40'h11);
    repeat (200) nstep();
    nwrite(A_CMD, 16'h0010);

    // E4: a release in (E,0) + 7 releases the new bank before it shows;
    // NOISE_BANK_NUM keeps its number. Channel 7 is noisy with no room.
    nstep_boundary(e4);
    number = nm.noise.bank_num;
    nwrite_at(A_CMD, 16'h0010, e4 + 7);
    check("release in (E,0) + 7 frees the new bank", nm.noise.bank_valid, 0);
    check("new counts never read", nm.drift_read_ok(A_NOISE_COUNT + 6, 16'd2, e4 - 100, e4 + 100, value), 0);
    check("bank number kept after the release", nshows(A_NOISE_BANK_NUM, number, e4 + 8), 1);
    check("BANK_VALID never read 1", nm.drift_read_ok(A_NOISE_STATUS, 16'h0001, e4 - 100, e4 + 100, value), 0);
    nquiet_edges(7, 40'h1_0101);

    // E5: the flags of channel 7 count in (E,0) + 1,023, also with a clear
    // completed in the cycle before
    nstep_boundary(e5);
    check("channel 7 decided", (nm.noise.waiting != null && nm.noise.waiting.flagged.size() == 1) ?
          nm.noise.waiting.flagged[0] : -1, 7);
    while (nm.xing_cycle < e5 + 1030) nstep();
    nwrite_at(A_CMD, 16'h0008, e5 + 1022);
    check("clear completed in (E,0) + 1,022 keeps the flag count", nm.noise.flag_cnt, 1);
    check("flag count from (E,0) + 1,024", nshows(A_NOISE_FLAG_CNT, 1, e5 + 1024), 1);
    check("flag count 0 after the clear", nshows(A_NOISE_FLAG_CNT, 0, e5 + 1023), 1);
    check("flag 7 from (E,0) + 1,024", nshows(A_NOISE_FLAGGED, 16'h0080, e5 + 1024), 1);
    check("waiting and limit hit from (E,0) + 1,024", nshows(A_NOISE_STATUS, 16'h000D, e5 + 1024), 1);

    // E6: a release completed in (E,0) and reported after the model stepped
    // E frees the held bank, which then takes the interval without a skip
    skips = nm.noise.skip_cnt;
    nstep_boundary(e6);
    check("bank held at E6", nm.noise.skip_cnt, skips + 1);
    nwrite_at(A_CMD, 16'h0010, e6);
    check("late release at (E,0) takes the bank", nm.noise.bank_num, nm.noise.intervals[nm.noise.intervals.size() - 1].number);
    check("no skip after the late release", nm.noise.skip_cnt, skips);
    check("no skip shown", nshows(A_NOISE_SKIP_CNT, skips + 1, e6 + 8), 0);
    check("bank number from (E,0) + 8", nshows(A_NOISE_BANK_NUM, nm.noise.bank_num, e6 + 8), 1);
    check("bank valid in (E,0)", nshows(A_NOISE_STATUS, 16'h000D, e6), 1);
    check("bank released in (E,0) + 1", nshows(A_NOISE_STATUS, 16'h000C, e6 + 1), 1);
    check("bank of E6 from (E,0) + 8", nshows(A_NOISE_STATUS, 16'h0005, e6 + 8), 1);
    foreach (nm.warnings[i]) $error("noise model warning: %s", nm.warnings[i]);

    // Ranges
    nwrite(A_NOISE_LAST, 16'd4000);
    check("NOISE_LAST clamped", nm.cfg.shadow.get(A_NOISE_LAST), 3546);
    nwrite(A_NOISE_PERIOD, 16'd13);
    check("NOISE_PERIOD clamped", nm.cfg.shadow.get(A_NOISE_PERIOD), 12);
    nwrite(A_NOISE_LIMIT, 16'd300);
    check("NOISE_MASK_LIMIT clamped", nm.cfg.shadow.get(A_NOISE_LIMIT), 256);
    foreach (nm.warnings[i]) $error("noise model warning: %s", nm.warnings[i]);
    nm.reset();
    check("AUTO_MASK reset", nm.noise.auto_mask, 0);
    check("interval reset", nm.noise.interval, 0);
    check("bank reset", nm.noise.bank_valid, 0);

    // -----------------------------------------------------------------------
    // Regional readout requests, packet words worked by hand
    // -----------------------------------------------------------------------
    rm = new(N_BOARDS);
    rvec = new[256];
    rcycle = 100;
    repeat (405) rstep();

    // Regions 0 and 2 of four hits, no flag: channels 3 and 40 kept
    r = r3_target(12'hABC);
    add_slot(r, 3, 5, 7);
    add_slot(r, 20, 1, 1);
    add_slot(r, 40, 10, 20, 1);
    add_slot(r, 60, 2, 2);
    rstep(1, r3_bits(4'b0101));
    expect_packet("regions 0 and 2", '{32'h65000000, 32'h70000ABC, 32'hC0002ABC, 32'h80030507, 32'h81280A14,
                                       32'hE0000006});

    // Corrected and overflowing record, every region
    r = r3_target(12'h123);
    add_slot(r, 33, 1, 2);
    r.sbe_words = 1;
    r.overflow  = 1;
    rstep(1, r3_bits(4'hF));
    expect_packet("SBE and OVERFLOW", '{32'h6F000001, 32'h70A00123, 32'hC0201123, 32'h80210102, 32'hE0010005});

    // A missing frame, then a truncated record read for region 1
    rstep(0);
    r = r3_target(12'h010);
    for (int c = 0; c < N_CH; c++) add_slot(r, c, 0, 1);
    r.trunc = 1;
    rstep(1, r3_bits(4'b0010));
    begin
      bit [31:0] w[$];
      w = '{32'h62000002, 32'h74400010, 32'hC0410010};
      for (int c = 16; c < 32; c++) w.push_back(32'h80000001 | (c << 16));
      w.push_back(32'hFFFF0000);
      w.push_back(32'h00000000);
      w.push_back(32'hE0020016);
      expect_packet("TRUNC with FRAME_LOSS, region 1", w);
    end

    // No-data and double-error records give the crossing word alone
    r = r3_target(0);
    r.nodata = 1;
    rstep(1, r3_bits(4'b1000));
    expect_packet("NODATA", '{32'h68000003, 32'h72000000, 32'hC1000000, 32'hE0030004});
    number = rm.l1_dbe_cnt;
    r = r3_target(12'h555);
    add_slot(r, 7, 1, 1);
    r.dbe = 1;
    r.dbe_words = 1;
    rstep(1, r3_bits(4'hF));
    expect_packet("DBE", '{32'h6F000004, 32'h71000000, 32'hC0800000, 32'hE0040004});
    check("L1_DBE_CNT counts the R3 read", rm.l1_dbe_cnt, number + 1);

    // A double-error R3 frame takes no number and flags the next R3; an
    // empty crossing still sends its block
    rstep_frame(1, ctc_frame_code::encode(r3_bits(4'h3)) ^ 16'h0011);
    check("dropped R3 frame queues nothing", rm.r3_queue.size(), 0);
    void'(r3_target(12'h0F0));
    rstep(1, r3_bits(4'b0001));
    expect_packet("after a dropped R3 frame", '{32'h61000005, 32'h740000F0, 32'hC00000F0, 32'hE0050004});

    // Mask 0 outside a write: counted, no request, no write error
    number = rm.write_err_cnt;
    rstep(1, r3_bits(4'h0));
    repeat (2) rstep();
    check("mask 0 counted", rm.r3_mask_err_cnt, 1);
    check("mask 0 requests nothing", rm.r3_counter, 6);
    check("mask 0 outside a write", rm.write_err_cnt, number);
    void'(rm.read_register(A_TIMING_STATUS, value));
    check("R3_MASK_ERR in TIMING_STATUS", value[6], 1);

    // A nonzero R3 between write frames 4 and 5 pauses the write
    for (int i = 0; i < 4; i++) rstep(1, write_bits({A_R3_BUFFERS, 16'd5}, i));
    void'(r3_target(12'h001));
    rstep(1, r3_bits(4'h9));
    for (int i = 4; i < 8; i++) rstep(1, write_bits({A_R3_BUFFERS, 16'd5}, i));
    check("paused write applied", rm.cfg.shadow.get(A_R3_BUFFERS), 5);
    check("paused write not broken", rm.write_err_cnt, number);
    expect_packet("R3 inside a write", '{32'h69000006, 32'h70000001, 32'hC0000001, 32'hE0060004});

    // Mask 0 after write frame 3 breaks the write
    for (int i = 0; i < 3; i++) rstep(1, write_bits({A_R3_LATENCY, 16'd100}, i));
    rstep(1, r3_bits(4'h0));
    rstep();
    check("mask 0 breaks the write", rm.write_err_cnt, number + 1);
    check("broken write not applied", rm.cfg.shadow.get(A_R3_LATENCY), 400);
    check("second mask 0 counted", rm.r3_mask_err_cnt, 2);

    // An R3 and an L1A in one frame are both served
    number = rm.event_queue.size();
    void'(r3_target(12'h002));
    data = r3_bits(4'h4);
    data[FC_L1A] = 1;
    rstep(1, data);
    check("L1A of the shared frame", rm.event_queue.size(), number + 1);
    expect_packet("R3 sharing a frame with an L1A", '{32'h64000007, 32'h70000002, 32'hC0000002, 32'hE0070004});

    // Eight buffers held with no trailer sent: the ninth R3 is lost, and a
    // missing frame before it sets the pending FRAME_LOSS
    rstep(0);
    void'(r3_target(12'h003));
    rstep(1, r3_bits(4'h1));
    check("R3 lost with 8 buffers held", rm.r3_lost_cnt, 1);
    check("lost R3 sends nothing", rm.packet_queue.size(), 0);
    void'(rm.read_register(A_R3_LOST_CNT, value));
    check("R3_LOST_CNT", value, 1);

    // A trailer one cycle before the decision still holds its buffer, two
    // cycles before frees it
    rm.packet_trailer_transferred(rcycle + 8);
    void'(r3_target(12'h003));
    rstep(1, r3_bits(4'h1));
    check("buffer freed one cycle before the decision still held", rm.r3_lost_cnt, 2);
    rm.packet_trailer_transferred(rcycle + 7);
    void'(r3_target(12'h00F));
    rstep(1, r3_bits(4'b0100));
    expect_packet("LOST and FRAME_LOSS delivered", '{32'h6400000A, 32'h7C00000F, 32'hC000000F, 32'hE00A0004});
    void'(r3_target(12'h00F));
    rstep(1, r3_bits(4'b0100));
    expect_packet("flags cleared", '{32'h6400000B, 32'h7000000F, 32'hC000000F, 32'hE00B0004});

    // A clear leaves the counter and a pending LOST flag
    void'(r3_target(12'h00F));
    rstep(1, r3_bits(4'b0100));
    check("third lost R3", rm.r3_lost_cnt, 3);
    rm.i2c_write(A_CMD, 16'h0008, rcycle, rcycle);
    check("clear: R3_LOST_CNT", rm.r3_lost_cnt, 0);
    check("clear: R3_MASK_ERR_CNT", rm.r3_mask_err_cnt, 0);
    void'(rm.read_register(A_TIMING_STATUS, value));
    check("clear: R3_MASK_ERR", value[6], 0);
    check("clear keeps the R3 counter", rm.r3_counter, 13);
    rm.packet_trailer_transferred(rcycle);
    void'(r3_target(12'h00F));
    rstep(1, r3_bits(4'b0100));
    expect_packet("LOST kept across a clear", '{32'h6400000D, 32'h7800000F, 32'hC000000F, 32'hE00D0004});

    // Ranges and reset
    rm.i2c_write(A_R3_BUFFERS, 16'd0, rcycle, rcycle);
    check("R3_BUFFERS 0 clamped", rm.cfg.shadow.get(A_R3_BUFFERS), 1);
    rm.i2c_write(A_R3_BUFFERS, 16'd20, rcycle, rcycle);
    check("R3_BUFFERS 20 clamped", rm.cfg.shadow.get(A_R3_BUFFERS), 16);
    rm.i2c_write(A_R3_LATENCY, 16'd10, rcycle, rcycle);
    check("R3_LATENCY 10 clamped", rm.cfg.shadow.get(A_R3_LATENCY), 16);
    rm.i2c_write(A_R3_LATENCY, 16'd500, rcycle, rcycle);
    check("R3_LATENCY 500 clamped", rm.cfg.shadow.get(A_R3_LATENCY), 480);
    foreach (rm.warnings[i]) $error("R3 model warning: %s", rm.warnings[i]);
    rm.reset();
    check("reset: R3 counter", rm.r3_counter, 0);
    check("reset: pending LOST", rm.r3_pending_lost, 0);
    check("reset: R3_BUFFERS", rm.cfg.shadow.get(A_R3_BUFFERS), 8);
    check("reset: R3_LATENCY", rm.cfg.shadow.get(A_R3_LATENCY), 400);
    void'(rm.read_register(A_R3_NUM_LO, value));
    check("reset: R3_NUM_LO", value, 0);
    void'(rm.read_register(A_VERSION, value));
    check("VERSION", value, 16'h0150);

    // At 16 boards region q is boards q, q+4, q+8 and q+12
    rm = new(16);
    rcycle = 100;
    repeat (405) rstep();
    r = r3_target(12'h100);
    add_slot(r, 82, 3, 9);
    add_slot(r, 200, 4, 6);
    rstep(1, r3_bits(4'b0010));
    expect_packet("board 5 in region 1", '{32'h62000000, 32'h70000100, 32'hC0001100, 32'h80520309, 32'hE0000005});
    r = r3_target(12'h101);
    add_slot(r, 82, 3, 9);
    add_slot(r, 200, 4, 6);
    rstep(1, r3_bits(4'b0001));
    expect_packet("board 12 in region 0", '{32'h61000001, 32'h70000101, 32'hC0001101, 32'h80C80406, 32'hE0010005});
    foreach (rm.warnings[i]) $error("R3 model warning: %s", rm.warnings[i]);

    foreach (model.warnings[i]) $error("model warning: %s", model.warnings[i]);
    foreach (model.cfg.warnings[i]) $error("model warning: %s", model.cfg.warnings[i]);
    if (errors == 0 && model.warnings.size() == 0 && model.cfg.warnings.size() == 0)
      $display("TEST PASSED tb_model checks=%0d", checks);
    else
      $display("TEST FAILED tb_model errors=%0d", errors);
    $finish;
  end

endmodule

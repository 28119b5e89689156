// =============================================================================
// tb_deskew.sv : edge extraction and deskew against a rule model
// =============================================================================
`include "ctc_defs.vh"

module tb_deskew #(
    parameter N_BOARDS = 4
);

  localparam N_CH = 16 * N_BOARDS;
  localparam REC_W = `CTC_REC_W(N_CH);
  localparam DEPTH = `CTC_PQ_DEPTH;
  localparam MAP_DELAY = `CTC_MAP_DELAY;
  // Fixed output cycles of this design, from (A, 0)
  localparam POP_DELAY = 31;
  localparam REC_DELAY = 41;
  localparam MAX_CYCLES = 2_000_000;

  // ---------------------------------------------------------------------------
  // Clock and devices under test
  // ---------------------------------------------------------------------------
  logic                      clk = 1'b0;
  logic                      rst_n = 1'b0;
  logic [      4*N_CH-1:0] samples;
  logic                      tb_run;
  logic [               3:0] tb_phase;
  logic [              15:0] tb_xing;
  logic [          N_CH-1:0] cfg_mask;
  logic [               5:0] cfg_dead;
  logic [      6*N_CH-1:0] cfg_fine;
  logic [      4*N_CH-1:0] cfg_coarse;
  logic [               5:0] cfg_phase;
  logic [              15:0] hist_xing;
  logic [              11:0] hist_bcid;
  logic                      clear;
  logic                      reg_rd;
  logic [              15:0] reg_addr;
  logic                      reg_ack;
  logic [              15:0] reg_rdata;

  wire  [          N_CH-1:0] edge_hit;
  wire  [      6*N_CH-1:0] edge_hit_fine;
  wire  [              15:0] edge_xing;
  wire  [          N_CH-1:0] edge_done;
  wire  [      6*N_CH-1:0] edge_done_tot;
  wire  [          N_CH-1:0] edge_done_double;
  wire                       map_valid;
  wire  [              15:0] map_xing;
  wire  [              11:0] map_bcid;
  wire  [          N_CH-1:0] map_bits;
  wire                       rec_valid;
  wire  [              15:0] rec_xing;
  wire  [         REC_W-1:0] rec_data;
  wire                       pop_valid;
  wire  [              15:0] pop_xing;
  wire  [          N_CH-1:0] pop_hit;
  wire  [      6*N_CH-1:0] pop_fine;

  always #5 clk = ~clk;

  ctc_edge #(
      .N_CH(N_CH)
  ) u_edge (
      .clk          (clk),
      .rst_n        (rst_n),
      .i_samples    (samples),
      .i_run        (tb_run),
      .i_phase      (tb_phase),
      .i_xing       (tb_xing),
      .i_ch_mask    (cfg_mask),
      .i_dead_time  (cfg_dead),
      .o_hit        (edge_hit),
      .o_hit_fine   (edge_hit_fine),
      .o_xing       (edge_xing),
      .o_done       (edge_done),
      .o_done_tot   (edge_done_tot),
      .o_done_double(edge_done_double)
  );

  ctc_deskew #(
      .N_BOARDS(N_BOARDS)
  ) u_deskew (
      .clk          (clk),
      .rst_n        (rst_n),
      .i_run        (tb_run),
      .i_phase      (tb_phase),
      .i_xing       (tb_xing),
      .i_hit        (edge_hit),
      .i_hit_fine   (edge_hit_fine),
      .i_hit_xing   (edge_xing),
      .i_done       (edge_done),
      .i_done_tot   (edge_done_tot),
      .i_done_double(edge_done_double),
      .i_ch_fine    (cfg_fine),
      .i_ch_coarse  (cfg_coarse),
      .i_phase_off  (cfg_phase),
      .o_hist_xing  (hist_xing),
      .i_hist_bcid  (hist_bcid),
      .m_map_valid  (map_valid),
      .m_map_xing   (map_xing),
      .m_map_bcid   (map_bcid),
      .m_map        (map_bits),
      .m_rec_valid  (rec_valid),
      .m_rec_xing   (rec_xing),
      .m_rec        (rec_data),
      .m_pop_valid  (pop_valid),
      .m_pop_xing   (pop_xing),
      .m_pop_hit    (pop_hit),
      .m_pop_fine   (pop_fine),
      .i_clear      (clear),
      .i_reg_rd     (reg_rd),
      .i_reg_addr   (reg_addr),
      .o_reg_ack    (reg_ack),
      .o_reg_rdata  (reg_rdata)
  );

  // ---------------------------------------------------------------------------
  // Run description: stimulus, configuration epochs and bunch numbers
  // ---------------------------------------------------------------------------
  typedef struct {
    int                b;
    bit [N_CH-1:0]     mask;
    int                dead;
    int                phase;
    bit [6*N_CH-1:0]   fine;
    bit [4*N_CH-1:0]   coarse;
  } epoch_t;

  bit     stream    [N_CH][];
  int     n_xings;
  int     n_bins;
  int     bcid_of   [];
  epoch_t epochs    [$];
  longint run_start;
  longint rst_from = 0;
  longint rst_until = 5;
  bit     running;

  // ---------------------------------------------------------------------------
  // Model state, written from the specification's rules
  // ---------------------------------------------------------------------------
  bit     m_last    [N_CH];
  bit     act       [N_CH];
  int     act_t0    [N_CH];
  int     act_te    [N_CH];
  bit     act_dbl   [N_CH];
  int     act_entry [N_CH];
  bit     q_valid   [N_CH][DEPTH];
  int     q_xing    [N_CH][DEPTH];
  int     q_fine    [N_CH][DEPTH];
  int     q_tot     [N_CH][DEPTH];
  bit     q_done    [N_CH][DEPTH];
  bit     q_dbl     [N_CH][DEPTH];
  bit     ovf_of    [int];
  int     drops     [N_BOARDS];

  typedef struct {
    longint        cyc;
    int            xing;
    int            bcid;
    bit [N_CH-1:0] map;
  } map_t;
  typedef struct {
    longint         cyc;
    int             xing;
    bit [REC_W-1:0] rec;
  } rec_t;
  typedef struct {
    longint          cyc;
    int              xing;
    bit [N_CH-1:0]   hit;
    bit [6*N_CH-1:0] fine;
  } pop_t;

  map_t   exp_map   [$];
  rec_t   exp_rec   [$];
  pop_t   exp_pop   [$];

  // Counts of checks and of the cases the stimulus reached
  int     errors = 0;
  int     map_checks = 0;
  int     rec_checks = 0;
  int     pop_checks = 0;
  int     reg_checks = 0;
  int     n_hits = 0;
  int     n_merges = 0;
  int     n_drops = 0;
  int     n_doubles = 0;
  int     n_saturated = 0;
  int     n_carry2 = 0;
  int     n_edge_fine = 0;
  int     n_trunc = 0;
  int     n_full_group = 0;
  int     n_saturated_cnt = 0;
  int     n_ovf_recs = 0;
  int     n_wraps = 0;
  int     n_resets = 0;
  longint cyc = 0;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $error("%0d: %s", cyc, msg);
  endfunction

  // Configuration in force for crossing x
  function automatic int epoch_of(int x);
    int lo = 0;
    int hi = epochs.size() - 1;
    while (lo < hi) begin
      int mid = (lo + hi + 1) / 2;
      if (epochs[mid].b <= x) lo = mid;
      else hi = mid - 1;
    end
    return lo;
  endfunction

  // Configuration visible at cycle cy for a group with commit delay cdly
  function automatic int epoch_at_cycle(longint cy, int cdly);
    longint from_b = cy - run_start - 2 - cdly;
    if (from_b < 0) return 0;
    return epoch_of(int'(from_b / 10));
  endfunction

  function automatic void model_reset();
    for (int c = 0; c < N_CH; c++) begin
      m_last[c]    = 0;
      act[c]       = 0;
      act_entry[c] = -1;
      for (int e = 0; e < DEPTH; e++) q_valid[c][e] = 0;
    end
    ovf_of.delete();
    for (int b = 0; b < N_BOARDS; b++) drops[b] = 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Model: deskew and pending queue (section 6)
  // ---------------------------------------------------------------------------
  function automatic int push_hit(int c, int r, int f, int e_idx);
    epoch_t ep = epochs[e_idx];
    int s = f + int'(ep.fine[6*c+:6]) + ep.phase;
    int carry = (s >= 80) ? 2 : (s >= 40) ? 1 : 0;
    int a = r + int'(ep.coarse[4*c+:4]) + carry;
    int fc = s - 40 * carry;
    n_hits++;
    if (carry == 2) n_carry2++;
    if (fc == 0 || fc == 39) n_edge_fine++;
    for (int e = 0; e < DEPTH; e++) begin
      if (q_valid[c][e] && q_xing[c][e] == a) begin
        q_dbl[c][e] = 1;
        n_merges++;
        return -1;
      end
    end
    for (int e = 0; e < DEPTH; e++) begin
      if (!q_valid[c][e]) begin
        q_valid[c][e] = 1;
        q_xing[c][e]  = a;
        q_fine[c][e]  = fc;
        q_tot[c][e]   = 0;
        q_done[c][e]  = 0;
        q_dbl[c][e]   = 0;
        return e;
      end
    end
    drops[c/16]++;
    ovf_of[a] = 1;
    n_drops++;
    return -1;
  endfunction

  function automatic void complete_hit(int c, int tot, bit dbl);
    int e = act_entry[c];
    if (tot == 63) n_saturated++;
    if (dbl) n_doubles++;
    if (e < 0) return;
    if (!q_valid[c][e]) begin
      fail($sformatf("model: completion of channel %0d to a removed entry", c));
      return;
    end
    q_tot[c][e]  = tot;
    q_dbl[c][e]  = q_dbl[c][e] | dbl;
    q_done[c][e] = 1;
  endfunction

  function automatic void model_close(int a);
    rec_t r;
    pop_t p;
    int count = 0;
    bit [`CTC_REC_SLOTS*13-1:0] slots = '0;
    r.cyc  = run_start + 10 * a + REC_DELAY;
    r.xing = a & 16'hFFFF;
    p.cyc  = run_start + 10 * a + POP_DELAY;
    p.xing = a & 16'hFFFF;
    p.hit  = '0;
    p.fine = '0;
    for (int c = 0; c < N_CH; c++) begin
      for (int e = 0; e < DEPTH; e++) begin
        if (q_valid[c][e] && q_xing[c][e] == a) begin
          if (!q_done[c][e]) fail($sformatf("model: channel %0d entry of %0d open at close", c, a));
          if (act_entry[c] == e) act_entry[c] = -1;
          if (count < `CTC_REC_SLOTS) begin
            slots[13*count+:13] = {q_dbl[c][e], 6'(q_tot[c][e]), 6'(q_fine[c][e])};
          end
          count++;
          p.hit[c]        = 1;
          p.fine[6*c+:6]  = 6'(q_fine[c][e]);
          q_valid[c][e]   = 0;
        end
      end
    end
    if (count > 32) n_trunc++;
    if (count > 32 && p.hit[31:0] == '1) n_full_group++;
    if (ovf_of.exists(a)) n_ovf_recs++;
    r.rec = {ovf_of.exists(a) ? 1'b1 : 1'b0, count > 32 ? 1'b1 : 1'b0, 9'(count),
             12'(bcid_of[a]), slots, p.hit};
    ovf_of.delete(a);
    exp_rec.push_back(r);
    exp_pop.push_back(p);
  endfunction

  // ---------------------------------------------------------------------------
  // Model: one port cycle (X, p), sections 5 and 6
  // ---------------------------------------------------------------------------
  function automatic void model_cycle(int x, int p);
    int   e_idx = epoch_of(x);
    int   dead = epochs[e_idx].dead;
    int   last_bin = 40 * x + 4 * p + 3;
    if (p == 0 && x >= 3) model_close(x - 3);
    for (int c = 0; c < N_CH; c++) begin
      bit masked = epochs[e_idx].mask[c];
      bit old_act = act[c];
      bit started = 0;
      int new_t0 = 0;
      int new_te = -1;
      bit new_dbl = 0;
      bit prev = m_last[c];
      for (int i = 0; i < 4; i++) begin
        int t = 40 * x + 4 * p + i;
        bit b = (masked || t >= n_bins) ? 1'b0 : stream[c][t];
        if (old_act && act_te[c] < 0 && !b) act_te[c] = t;
        if (started && new_te < 0 && !b) new_te = t;
        if (b && !prev) begin
          if (started) new_dbl = 1;
          else if (old_act && t > act_t0[c] && t <= act_t0[c] + dead) act_dbl[c] = 1;
          else begin
            started = 1;
            new_t0  = t;
          end
        end
        prev = b;
      end
      m_last[c] = prev;

      // Completion of the active hit, then the edge
      if (old_act) begin
        int lim = (act_te[c] >= 0 && act_te[c] < act_t0[c] + 63) ? act_te[c] : act_t0[c] + 63;
        if (last_bin >= lim && last_bin >= act_t0[c] + dead) begin
          complete_hit(c, lim - act_t0[c], act_dbl[c]);
          act[c] = 0;
        end else if (started) begin
          fail($sformatf("model: channel %0d starts a hit before completing one", c));
        end
      end
      if (started) begin
        int lim;
        act_entry[c] = push_hit(c, x, new_t0 - 40 * x, e_idx);
        act[c]       = 1;
        act_t0[c]    = new_t0;
        act_te[c]    = new_te;
        act_dbl[c]   = new_dbl;
        lim = (new_te >= 0 && new_te < new_t0 + 63) ? new_te : new_t0 + 63;
        if (last_bin >= lim && last_bin >= new_t0 + dead) begin
          complete_hit(c, lim - new_t0, new_dbl);
          act[c] = 0;
        end
      end
    end

    // Trigger map of crossing x is final after (x, 9)
    if (p == 9) begin
      map_t m;
      m.cyc  = run_start + 10 * x + MAP_DELAY;
      m.xing = x & 16'hFFFF;
      m.bcid = bcid_of[x];
      m.map  = '0;
      for (int c = 0; c < N_CH; c++) begin
        for (int e = 0; e < DEPTH; e++) if (q_valid[c][e] && q_xing[c][e] == x) m.map[c] = 1;
      end
      exp_map.push_back(m);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Output checks
  // ---------------------------------------------------------------------------
  task automatic check_outputs();
    if (exp_map.size() > 0 && exp_map[0].cyc < cyc) begin
      fail($sformatf("map of crossing %0d missing", exp_map[0].xing));
      void'(exp_map.pop_front());
    end
    if (exp_map.size() > 0 && exp_map[0].cyc == cyc) begin
      map_t m = exp_map.pop_front();
      map_checks++;
      if (map_valid !== 1'b1) fail($sformatf("map of crossing %0d not valid", m.xing));
      else if (map_xing !== 16'(m.xing) || map_bcid !== 12'(m.bcid) || map_bits !== m.map)
        fail($sformatf("map of crossing %0d: xing %0d bcid %0d map %h, expected bcid %0d map %h",
                       m.xing, map_xing, map_bcid, map_bits, m.bcid, m.map));
    end else if (map_valid !== 1'b0) fail("unexpected map");

    if (exp_rec.size() > 0 && exp_rec[0].cyc < cyc) begin
      fail($sformatf("record of crossing %0d missing", exp_rec[0].xing));
      void'(exp_rec.pop_front());
    end
    if (exp_rec.size() > 0 && exp_rec[0].cyc == cyc) begin
      rec_t r = exp_rec.pop_front();
      rec_checks++;
      if (rec_valid !== 1'b1) fail($sformatf("record of crossing %0d not valid", r.xing));
      else if (rec_xing !== 16'(r.xing) || rec_data !== r.rec)
        fail($sformatf("record of crossing %0d: xing %0d\n got %h\n exp %h", r.xing, rec_xing,
                       rec_data, r.rec));
    end else if (rec_valid !== 1'b0) fail("unexpected record");

    if (exp_pop.size() > 0 && exp_pop[0].cyc < cyc) begin
      fail($sformatf("pop of crossing %0d missing", exp_pop[0].xing));
      void'(exp_pop.pop_front());
    end
    if (exp_pop.size() > 0 && exp_pop[0].cyc == cyc) begin
      pop_t p = exp_pop.pop_front();
      bit bad = 0;
      pop_checks++;
      if (pop_valid !== 1'b1) fail($sformatf("pop of crossing %0d not valid", p.xing));
      else begin
        if (pop_xing !== 16'(p.xing) || pop_hit !== p.hit) bad = 1;
        for (int c = 0; c < N_CH; c++) if (p.hit[c] && pop_fine[6*c+:6] !== p.fine[6*c+:6]) bad = 1;
        if (bad) fail($sformatf("pop of crossing %0d: hit %h fine %h, expected %h %h", p.xing,
                                pop_hit, pop_fine, p.hit, p.fine));
      end
    end else if (pop_valid !== 1'b0) fail("unexpected pop");

    if (reg_ack !== 1'b1 && reg_rdata !== 16'd0) fail("read data while no acknowledge");
  endtask

  // ---------------------------------------------------------------------------
  // BCID history, as the timing unit answers it
  // ---------------------------------------------------------------------------
  // Valid for the described crossing and the 31 before it, unknown otherwise.
  // The lookup index is a register, so it is answered once per cycle.
  int desc_xing = -1;

  function automatic void answer_history();
    int age = desc_xing - int'(hist_xing);
    if (desc_xing >= 0 && age >= 0 && age <= 31 && int'(hist_xing) < bcid_of.size())
      hist_bcid = 12'(bcid_of[hist_xing]);
    else hist_bcid = 'x;
  endfunction

  // ---------------------------------------------------------------------------
  // One cycle: check, then drive port cycle cyc and run the model
  // ---------------------------------------------------------------------------
  bit     rd_req = 0;
  logic [15:0] rd_addr = '0;

  task automatic step();
    longint pc;
    int e_edge, e_desk;
    @(posedge clk);
    #1;
    cyc++;
    if (cyc > MAX_CYCLES) begin
      $error("TEST FAILED tb_deskew: cycle watchdog");
      $fatal(1);
    end
    check_outputs();

    rst_n    = !(cyc >= rst_from && cyc < rst_until);
    reg_rd   = rd_req;
    reg_addr = rd_req ? rd_addr : $urandom;
    rd_req   = 0;

    if (!running || cyc < run_start) begin
      tb_run     = 0;
      tb_phase   = 0;
      tb_xing    = 0;
      desc_xing  = -1;
      samples    = {N_CH{4'($urandom)}};
      answer_history();
      return;
    end

    // Time base describes the previous port cycle
    pc = cyc - 1 - run_start;
    if (pc >= 0) begin
      tb_run    = 1;
      tb_phase  = 4'(pc % 10);
      tb_xing   = 16'(pc / 10);
      desc_xing = int'(pc / 10);
    end else begin
      tb_run    = 0;
      tb_phase  = 0;
      tb_xing   = 0;
      desc_xing = -1;
    end
    answer_history();

    e_edge   = epoch_at_cycle(cyc, `CTC_CDLY_EDGE);
    e_desk   = epoch_at_cycle(cyc, `CTC_CDLY_DESKEW);
    cfg_mask   = epochs[e_edge].mask;
    cfg_dead   = 6'(epochs[e_edge].dead);
    cfg_fine   = epochs[e_desk].fine;
    cfg_coarse = epochs[e_desk].coarse;
    cfg_phase  = 6'(epochs[e_desk].phase);

    // Words beyond the stimulus are empty
    pc = cyc - run_start;
    begin
      int x = int'(pc / 10);
      int p = int'(pc % 10);
      for (int c = 0; c < N_CH; c++) begin
        for (int i = 0; i < 4; i++) begin
          samples[4*c+i] = (x < n_xings) ? stream[c][40*x+4*p+i] : 1'b0;
        end
      end
      model_cycle(x, p);
    end
  endtask

  // Reset asserted from the next cycle for a number of cycles. Outputs due
  // after its first cycle are abandoned.
  task automatic assert_reset(int cycles);
    longint now = cyc + 1;
    n_resets++;
    rst_from  = now;
    rst_until = now + cycles;
    running   = 0;
    while (exp_map.size() > 0 && exp_map[$].cyc > now) void'(exp_map.pop_back());
    while (exp_rec.size() > 0 && exp_rec[$].cyc > now) void'(exp_rec.pop_back());
    while (exp_pop.size() > 0 && exp_pop[$].cyc > now) void'(exp_pop.pop_back());
  endtask

  // Read a register, continuing the run meanwhile
  task automatic reg_read(input logic [15:0] addr, output bit acked, output logic [15:0] data);
    rd_req  = 1;
    rd_addr = addr;
    step();
    acked = 0;
    data  = 'x;
    for (int i = 0; i < `CTC_REG_TIMEOUT; i++) begin
      step();
      if (reg_ack === 1'b1) begin
        if (acked) fail("second acknowledge");
        acked = 1;
        data  = reg_rdata;
      end
    end
  endtask

  task automatic check_drop_counts();
    bit acked;
    logic [15:0] data;
    for (int b = 0; b < N_BOARDS; b++) begin
      reg_read(16'(`CTC_A_DROP_CNT + b), acked, data);
      reg_checks++;
      if (!acked || data !== 16'(drops[b] > 65535 ? 65535 : drops[b]))
        fail($sformatf("DROP_CNT[%0d] ack %0d data %0d, expected %0d", b, acked, data, drops[b]));
    end
    if (N_BOARDS < 16) begin
      reg_read(16'(`CTC_A_DROP_CNT + N_BOARDS), acked, data);
      reg_checks++;
      if (acked) fail("answer for a board beyond N_BOARDS");
    end
    reg_read(`CTC_A_XING, acked, data);
    reg_checks++;
    if (acked) fail("answer for an address of another unit");
  endtask

  // ---------------------------------------------------------------------------
  // Run set-up
  // ---------------------------------------------------------------------------
  function automatic epoch_t default_epoch();
    epoch_t ep;
    ep.b      = 0;
    ep.mask   = '0;
    ep.dead   = `CTC_RST_DEAD_TIME;
    ep.phase  = 0;
    ep.fine   = '0;
    ep.coarse = '0;
    return ep;
  endfunction

  function automatic void new_run(int xings);
    n_xings = xings;
    n_bins  = 40 * xings;
    for (int c = 0; c < N_CH; c++) begin
      stream[c] = new[n_bins];
      for (int t = 0; t < n_bins; t++) stream[c][t] = 0;
    end
    bcid_of = new[xings + 1000];
    foreach (bcid_of[x]) bcid_of[x] = x % 3564;
    epochs.delete();
    epochs.push_back(default_epoch());
  endfunction

  // A BCR makes crossing b an orbit boundary
  function automatic void orbit_at(int b);
    for (int x = b; x < bcid_of.size(); x++) bcid_of[x] = (x - b) % 3564;
  endfunction

  function automatic void pulse(int c, int t0, int width);
    for (int t = t0; t < t0 + width && t < n_bins; t++) if (t >= 0) stream[c][t] = 1;
  endfunction

  // Random pulses, mean gap in bins per channel, with close pairs
  function automatic void random_traffic(int from_bin, int to_bin, int mean_gap);
    for (int c = 0; c < N_CH; c++) begin
      int t = from_bin + $urandom_range(mean_gap);
      while (t < to_bin) begin
        int width;
        int kind = $urandom_range(99);
        if (kind < 70) width = $urandom_range(1, 8);
        else if (kind < 90) width = $urandom_range(9, 40);
        else width = $urandom_range(41, 90);
        pulse(c, t, (t + width < to_bin) ? width : to_bin - t);
        if ($urandom_range(99) < 20) t += width + $urandom_range(1, 12);
        else t += width + 1 + $urandom_range(2 * mean_gap);
      end
    end
  endfunction

  function automatic epoch_t random_epoch(int b);
    epoch_t ep = default_epoch();
    ep.b = b;
    for (int c = 0; c < N_CH; c++) begin
      ep.mask[c]        = ($urandom_range(19) == 0);
      ep.fine[6*c+:6]   = 6'($urandom_range(39));
      ep.coarse[4*c+:4] = 4'($urandom_range(15));
    end
    case ($urandom_range(3))
      0: ep.dead = 0;
      1: ep.dead = 63;
      default: ep.dead = $urandom_range(63);
    endcase
    ep.phase = $urandom_range(39);
    return ep;
  endfunction

  // Start the run: first strobe start_delay cycles after the reset ends
  task automatic start_run(int start_delay);
    model_reset();
    running   = 1;
    run_start = rst_until + start_delay;
  endtask

  task automatic run_cycles(longint end_cycle);
    while (cyc < end_cycle) step();
  endtask

  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------
  // Random traffic and configuration, a reset under traffic, and a restart
  // with a hit and a register read in the first cycle after reset.
  task automatic scenario_random(int xings, int mean_gap);
    bit acked;
    logic [15:0] data;
    int b;

    new_run(xings);
    random_traffic(0, 40 * (xings - 25), mean_gap);
    b = 20 + $urandom_range(20);
    while (b < xings - 30) begin
      orbit_at(b);
      epochs.push_back(random_epoch(b));
      b += 15 + $urandom_range(40);
    end
    start_run(0);
    run_cycles(run_start + 10 * xings);
    check_drop_counts();

    // Counter clear
    @(negedge clk);
    clear = 1;
    step();
    clear = 0;
    for (int i = 0; i < N_BOARDS; i++) drops[i] = 0;
    check_drop_counts();

    // Reset under traffic
    assert_reset(2 + $urandom_range(3));
    new_run(xings);
    random_traffic(0, 40 * xings, mean_gap / 2 + 1);
    b = 10 + $urandom_range(10);
    orbit_at(b);
    epochs.push_back(random_epoch(b));
    start_run(3);
    run_cycles(run_start + 10 * (30 + $urandom_range(40)) + $urandom_range(9));
    assert_reset(3 + $urandom_range(4));

    // Hit and register read in the first cycle after reset
    new_run(xings);
    pulse(0, 0, 3);
    pulse(N_CH - 1, 1, 70);
    random_traffic(40, 40 * (xings - 25), mean_gap);
    start_run(0);
    run_cycles(rst_until - 1);
    rd_req  = 1;
    rd_addr = `CTC_A_DROP_CNT;
    step();
    step();
    reg_checks++;
    if (reg_ack !== 1'b1 || reg_rdata !== 16'd0) fail("read in the first cycle after reset");
    run_cycles(run_start + 10 * xings);
    check_drop_counts();
  endtask

  // Directed cases of sections 5 and 6
  task automatic scenario_directed();
    epoch_t ep;
    int x;
    new_run(420);
    ep = default_epoch();

    // Crossing boundaries and carries: fine offset 1 and phase 0 first
    orbit_at(10);
    ep.b = 10;
    for (int c = 0; c < N_CH; c++) ep.fine[6*c+:6] = 6'd1;
    ep.fine[6*2+:6]   = 6'd39;
    ep.coarse[4*2+:4] = 4'd15;
    ep.phase          = 0;
    epochs.push_back(ep);
    pulse(0, 40 * 12 + 38, 2);  // s = 39, fine 39 of crossing 12
    pulse(1, 40 * 12 + 39, 2);  // s = 40, fine 0 of crossing 13
    pulse(3, 40 * 13 + 0, 1);  // s = 1

    // Phase 39 with coarse 15 and fine offset 39: carry 2
    orbit_at(20);
    ep.b     = 20;
    ep.phase = 39;
    epochs.push_back(ep);
    pulse(2, 40 * 22 + 39, 5);  // s = 117, crossing 39, fine 37
    pulse(2, 40 * 24 + 2, 3);  // s = 80, crossing 41, fine 0
    pulse(2, 40 * 26 + 1, 3);  // s = 79, crossing 41, merged
    pulse(4, 40 * 22 + 0, 1);  // s = 40 with fine offset 1

    // Phase change 39 to 0 under traffic, hits either side of the boundary
    orbit_at(40);
    ep.b     = 40;
    ep.phase = 0;
    epochs.push_back(ep);
    for (int c = 5; c < 12; c++) pulse(c, 40 * 40 - 4 + (c % 4), 2);
    for (int c = 12; c < 20; c++) pulse(c, 40 * 40 + (c % 4), 2);

    // And back from 0 to 39
    orbit_at(50);
    ep.b     = 50;
    ep.phase = 39;
    epochs.push_back(ep);
    for (int c = 5; c < 12; c++) pulse(c, 40 * 50 - 4 + (c % 4), 2);
    for (int c = 12; c < 20; c++) pulse(c, 40 * 50 + (c % 4), 2);

    // Dead time 0: double pulse in one word and pairs across words
    orbit_at(60);
    ep.b     = 60;
    ep.phase = 0;
    ep.dead  = 0;
    for (int c = 0; c < N_CH; c++) begin
      ep.fine[6*c+:6]   = 6'd0;
      ep.coarse[4*c+:4] = 4'd0;
    end
    epochs.push_back(ep);
    pulse(20, 40 * 62 + 0, 1);  // 0101 in one word
    pulse(20, 40 * 62 + 2, 1);
    pulse(21, 40 * 62 + 3, 1);  // edges at 3 and 5, two hits of one crossing
    pulse(21, 40 * 62 + 5, 1);
    pulse(22, 40 * 63 + 39, 1);  // edges at 39 and 41, two crossings
    pulse(22, 40 * 64 + 1, 2);
    pulse(23, 40 * 65 + 2, 1);  // starts and completes in one word
    pulse(23, 40 * 65 + 4, 1);  // then a hit in the next word

    // Dead time 63: double inside, new hit just after
    orbit_at(70);
    ep.b    = 70;
    ep.dead = 63;
    epochs.push_back(ep);
    pulse(24, 40 * 72 + 5, 2);
    pulse(24, 40 * 72 + 5 + 63, 1);  // at t0 + 63: double
    pulse(25, 40 * 73 + 5, 2);
    pulse(25, 40 * 73 + 5 + 64, 1);  // at t0 + 64: new hit
    pulse(26, 40 * 74 + 3, 1);  // double across words inside the dead time
    pulse(26, 40 * 74 + 6, 1);

    // ToT saturation around 63 bins
    orbit_at(80);
    ep.b    = 80;
    ep.dead = 4;
    epochs.push_back(ep);
    pulse(27, 40 * 82 + 7, 62);
    pulse(28, 40 * 82 + 7, 63);
    pulse(29, 40 * 82 + 7, 64);
    pulse(30, 40 * 82 + 39, 120);

    // Full queue: seven hits of one channel within its entries' lifetime
    orbit_at(90);
    ep.b = 90;
    ep.coarse[4*31+:4] = 4'd15;
    ep.coarse[4*32+:4] = 4'd15;
    epochs.push_back(ep);
    for (int k = 0; k < 7; k++) pulse(31, 40 * (92 + k) + 10, 2);
    for (int k = 0; k < 8; k++) pulse(32, 40 * (92 + k) + 10 + k, 2);

    // Truncation: every channel in one crossing, and a mask on half of them
    for (int c = 0; c < N_CH; c++) pulse(c, 40 * 130 + (c % 40), 3);
    orbit_at(140);
    ep.b = 140;
    for (int c = 0; c < N_CH; c++) ep.mask[c] = c[0];
    epochs.push_back(ep);
    for (int c = 0; c < N_CH; c++) pulse(c, 40 * 141 + (c % 40), 3);
    // A mask edge: channel 40 masked from crossing 150 while its pulse is high
    orbit_at(150);
    ep.b = 150;
    ep.mask = '0;
    ep.mask[40] = 1'b1;
    epochs.push_back(ep);
    pulse(40, 40 * 150 - 6, 20);
    pulse(41, 40 * 150 - 6, 20);

    // First group of 32 channels full, later channels hit as well
    orbit_at(160);
    ep = default_epoch();
    ep.b = 160;
    epochs.push_back(ep);
    for (int c = 0; c < N_CH; c++) pulse(c, 40 * 162 + (c % 37), 2);

    // Background and a random epoch to finish
    random_traffic(40 * 170, 40 * 380, 120);
    orbit_at(200);
    epochs.push_back(random_epoch(200));
    orbit_at(300);
    epochs.push_back(random_epoch(300));

    start_run(2);
    run_cycles(run_start + 10 * n_xings);
    check_drop_counts();
  endtask

  // Natural BCID wrap from 3563 to 0 with hits assigned across it
  task automatic scenario_wrap();
    epoch_t ep = default_epoch();
    new_run(3600);
    ep.b = 0;
    for (int c = 0; c < N_CH; c++) begin
      ep.coarse[4*c+:4] = 4'(c % 16);
      ep.fine[6*c+:6]   = 6'(c % 40);
    end
    ep.phase = 20;
    epochs[0] = ep;
    random_traffic(40 * 3530, 40 * 3575, 60);
    random_traffic(40 * 10, 40 * 40, 200);
    for (int x = 3540; x < 3570; x++) if (bcid_of[x] == 0) n_wraps++;
    start_run(1);
    run_cycles(run_start + 10 * n_xings);
    check_drop_counts();
  endtask

  // Coarse offsets alternating between 15 and 0 keep every queue full, about
  // one drop per channel and crossing, until DROP_CNT saturates.
  task automatic scenario_saturate();
    epoch_t ep = default_epoch();
    int xings = 10000;
    new_run(xings);
    for (int x = 8; x < xings - 30; x += 8) begin
      orbit_at(x);
      ep.b = x;
      for (int c = 0; c < N_CH; c++) ep.coarse[4*c+:4] = ((x / 8) % 2) ? 4'd15 : 4'd0;
      epochs.push_back(ep);
    end
    for (int x = 0; x < xings - 30; x++) begin
      for (int c = 0; c < N_CH; c++) pulse(c, 40 * x + 5 + (c % 20), 2);
    end
    start_run(0);
    run_cycles(run_start + 10 * xings);
    check_drop_counts();
    for (int b = 0; b < N_BOARDS; b++) if (drops[b] > 65535) n_saturated_cnt++;
    @(negedge clk);
    clear = 1;
    step();
    clear = 0;
    for (int i = 0; i < N_BOARDS; i++) drops[i] = 0;
    check_drop_counts();
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    string scenario;
    $display("TEST STARTED tb_deskew");
    if (!$value$plusargs("SCENARIO=%s", scenario)) scenario = "random";
    rst_n    = 1'b0;
    clear    = 0;
    reg_rd   = 0;
    reg_addr = '0;
    samples  = '0;
    tb_run   = 0;
    tb_phase = 0;
    tb_xing  = 0;
    running  = 0;
    epochs.push_back(default_epoch());
    repeat (2) step();

    case (scenario)
      "random": scenario_random(400, 150);
      "dense": scenario_random(300, 40);
      "directed": scenario_directed();
      "wrap": scenario_wrap();
      "saturate": scenario_saturate();
      default: fail($sformatf("unknown scenario %s", scenario));
    endcase

    $display("tb_deskew %s: maps %0d records %0d pops %0d reads %0d", scenario, map_checks,
             rec_checks, pop_checks, reg_checks);
    $display("  hits %0d merges %0d drops %0d doubles %0d saturated %0d carry2 %0d",
             n_hits, n_merges, n_drops, n_doubles, n_saturated, n_carry2);
    $display("  fine 0/39 %0d truncated %0d overflow records %0d wraps %0d resets %0d",
             n_edge_fine, n_trunc, n_ovf_recs, n_wraps, n_resets);
    $display("  full first group %0d saturated counters %0d", n_full_group, n_saturated_cnt);

    // Every scenario must reach the cases it was written for
    if (map_checks < 100 || rec_checks < 100 || pop_checks < 100 || reg_checks < 3)
      fail("too few checks");
    if (scenario == "directed" && (n_drops == 0 || n_trunc == 0 || n_carry2 == 0 ||
        n_saturated == 0 || n_doubles == 0 || n_edge_fine == 0 || n_merges == 0 ||
        n_ovf_recs == 0 || n_full_group == 0))
      fail("directed cases not reached");
    if (scenario == "wrap" && n_wraps == 0) fail("no BCID wrap");
    if (scenario == "saturate" && n_saturated_cnt == 0) fail("DROP_CNT did not saturate");
    if ((scenario == "random" || scenario == "dense") && (n_resets == 0 || n_drops == 0))
      fail("no reset or no drop in the random run");

    if (errors == 0) $display("TEST PASSED tb_deskew %s", scenario);
    else $error("TEST FAILED tb_deskew %s errors=%0d", scenario, errors);
    $finish;
  end

endmodule

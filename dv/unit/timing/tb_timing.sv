// =============================================================================
// tb_timing.sv : unit testbench of ctc_timing
// =============================================================================
`include "ctc_defs.vh"

module tb_timing;

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int PHASES = `CTC_PHASES;
  localparam int BCID_LAST = 3563;
  localparam int TYPES = 5;
  localparam int T_BCR = 0;
  localparam int T_ECR = 1;
  localparam int T_L1A = 2;
  localparam int T_TP = 3;
  localparam int T_CAL = 4;
  localparam int REG_TIMEOUT = `CTC_REG_TIMEOUT;
  localparam int CNT_MAX = 16'hFFFF;
  localparam int STREAM_LAG = `CTC_STREAM_LAG;
  localparam int FRAME_XINGS = `CTC_FRAME_XINGS;
  localparam int REG_LAST = 16'h020E;
  localparam int FO_FIRST = 16'h0250;
  localparam int FO_LAST = 16'h0259;
  localparam logic [15:0] FRAME_XOR = `CTC_FRAME_XOR;

  // Frame classes of the reference decoder
  localparam byte CLASS_CLEAN = 0;
  localparam byte CLASS_SBE = 1;
  localparam byte CLASS_DBE = 2;
  localparam byte CLASS_MISS = 3;

  typedef struct packed {
    logic [3:0]  l1a_delay;
    logic [3:0]  skew_a;
    logic [3:0]  skew_b;
    logic [3:0]  skew_sel;
    logic [8:0]  latency;
    logic [2:0]  win_len;
    logic [2:0]  win_pre;
    logic [23:0] ecr_reset;
    logic        stream_en;
    logic        failover_en;
    logic        primary;
    logic [7:0]  limit;
    logic [8:0]  r3_latency;
  } cfg_t;

  localparam cfg_t CFG_RESET = '{
      l1a_delay: 4'd0,
      skew_a: 4'd0,
      skew_b: 4'd0,
      skew_sel: 4'hC,
      latency: 9'd400,
      win_len: 3'd3,
      win_pre: 3'd1,
      ecr_reset: 24'd0,
      stream_en: 1'b0,
      failover_en: 1'b1,
      primary: 1'b0,
      limit: 8'd16,
      r3_latency: 9'd400
  };

  // ---------------------------------------------------------------------------
  // Clock and device under test
  // ---------------------------------------------------------------------------
  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  logic        bc_strobe = 1'b0;
  logic        fcmd_valid = 1'b0;
  logic [15:0] fcmd_frame = '0;
  logic        fcmd_b_valid = 1'b0;
  logic [15:0] fcmd_b_frame = '0;
  cfg_t        cfg = CFG_RESET;
  logic [15:0] hist_xing = '0;
  logic        clear = 1'b0;
  logic        reg_rd = 1'b0;
  logic [15:0] reg_addr = '0;

  wire         run;
  wire  [ 3:0] phase;
  wire  [15:0] xing;
  wire  [11:0] bcid;
  wire         orbit;
  wire  [11:0] hist_bcid;
  wire         l1a_valid;
  wire  [23:0] l1a_l1id;
  wire  [15:0] l1a_trig;
  wire  [15:0] l1a_first;
  wire  [ 2:0] l1a_len;
  wire         tp;
  wire         cal;
  wire         str_valid;
  wire  [15:0] str_first;
  wire  [ 2:0] str_len;
  wire  [11:0] str_bcid;
  wire  [23:0] str_num;
  wire         wr_valid;
  wire  [15:0] wr_addr;
  wire  [15:0] wr_data;
  wire         reg_ack;
  wire  [15:0] reg_rdata;
  wire         strobe_err;
  wire         r3_valid;
  wire  [15:0] r3_trig;
  wire  [ 3:0] r3_mask;
  wire  [23:0] r3_num;
  wire         r3_floss;

  always #5 clk = ~clk;

  ctc_timing dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .i_bc_strobe (bc_strobe),
      .s_fcmd_valid(fcmd_valid),
      .s_fcmd_frame(fcmd_frame),
      .s_fcmd_b_valid(fcmd_b_valid),
      .s_fcmd_b_frame(fcmd_b_frame),
      .i_l1a_delay (cfg.l1a_delay),
      .i_skew_a    (cfg.skew_a),
      .i_skew_b    (cfg.skew_b),
      .i_skew_sel  (cfg.skew_sel),
      .i_l1_latency(cfg.latency),
      .i_win_len   (cfg.win_len),
      .i_win_pre   (cfg.win_pre),
      .i_ecr_reset (cfg.ecr_reset),
      .i_stream_en (cfg.stream_en),
      .i_failover_en(cfg.failover_en),
      .i_fcmd_primary(cfg.primary),
      .i_failover_limit(cfg.limit),
      .i_r3_latency(cfg.r3_latency),
      .o_run       (run),
      .o_phase     (phase),
      .o_xing      (xing),
      .o_bcid      (bcid),
      .o_orbit     (orbit),
      .o_strobe_err(strobe_err),
      .i_hist_xing (hist_xing),
      .o_hist_bcid (hist_bcid),
      .m_l1a_valid (l1a_valid),
      .m_l1a_l1id  (l1a_l1id),
      .m_l1a_trig  (l1a_trig),
      .m_l1a_first (l1a_first),
      .m_l1a_len   (l1a_len),
      .o_tp        (tp),
      .o_cal       (cal),
      .m_r3_valid  (r3_valid),
      .m_r3_trig   (r3_trig),
      .m_r3_mask   (r3_mask),
      .m_r3_num    (r3_num),
      .m_r3_floss  (r3_floss),
      .m_str_valid (str_valid),
      .m_str_first (str_first),
      .m_str_len   (str_len),
      .m_str_bcid  (str_bcid),
      .m_str_num   (str_num),
      .m_wr_valid  (wr_valid),
      .m_wr_addr   (wr_addr),
      .m_wr_data   (wr_data),
      .i_clear     (clear),
      .i_reg_rd    (reg_rd),
      .i_reg_addr  (reg_addr),
      .o_reg_ack   (reg_ack),
      .o_reg_rdata (reg_rdata)
  );

  // ---------------------------------------------------------------------------
  // Bookkeeping
  // ---------------------------------------------------------------------------
  string  test_name;
  int     errors = 0;
  int     checks = 0;
  longint cycle = 0;
  longint max_cycles = 400000;
  int     n_releases          [TYPES];
  int     n_writes = 0;
  int     n_reads = 0;
  int     n_reads_foreign = 0;
  int     n_hist = 0;
  int     n_orbit_err = 0;
  int     n_bcr_in_step = 0;
  int     n_resets = 0;
  int     n_sbe = 0;
  int     n_dbe = 0;
  int     n_write_err = 0;
  int     n_strobe_err = 0;
  int     n_strobe_missing = 0;
  int     n_strobe_wrong = 0;
  int     max_queue = 0;
  int     n_str = 0;
  int     n_str_len           [    5];
  int     n_str_high = 0;
  int     n_str_zero = 0;
  int     n_str_starts = 0;
  int     n_str_stops = 0;
  int     n_r3 = 0;
  int     n_r3_floss = 0;
  int     n_r3_with_l1a = 0;
  int     n_r3_mask_err = 0;
  int     n_r3_paused = 0;
  int     n_r3_pause_position [8];
  int     n_r3_break = 0;
  int     n_r3_queue_max = 0;
  bit     check_cmds = 1'b1;
  bit     dut_ready = 1'b0;
  bit     verbose = 1'b0;

  function automatic void fail(input string message);
    errors++;
    if (errors <= 20) $error("%s (cycle %0d)", message, cycle);
  endfunction

  // ---------------------------------------------------------------------------
  // Reference frame code
  // ---------------------------------------------------------------------------
  // The decoder below is a nearest-codeword table built from the encoder, so
  // it shares no syndrome logic with the design.
  int data_position[11] = '{3, 5, 6, 7, 9, 10, 11, 12, 13, 14, 15};
  byte frame_class[65536];
  shortint frame_data[65536];

  logic [15:0] codeword[2048];

  // A table lookup, because the simulator of the coverage build copies a
  // function body into every call and the unrolled encoder made that build
  // take half an hour
  function automatic logic [15:0] encode(input logic [10:0] data);
    return codeword[data];
  endfunction

  function automatic logic [15:0] compute_code(input logic [10:0] data);
    logic [15:0] code = '0;
    for (int i = 0; i < 11; i++) code[data_position[i]] = data[i];
    for (int j = 0; j < 4; j++) begin
      logic check = 1'b0;
      for (int q = 1; q < 16; q++) if (q != (1 << j) && (q & (1 << j))) check ^= code[q];
      code[1<<j] = check;
    end
    code[0] = ^code[15:1];
    return code;
  endfunction

  // Frame as it travels, with the pattern applied
  function automatic logic [15:0] wire_code(input logic [10:0] data);
    return encode(data) ^ FRAME_XOR;
  endfunction

  function automatic void build_code_table();
    for (int w = 0; w < 65536; w++) frame_class[w] = CLASS_DBE;
    for (int d = 0; d < 2048; d++) codeword[d] = compute_code(d[10:0]);
    for (int d = 0; d < 2048; d++) begin
      logic [15:0] code = codeword[d];
      if (frame_class[code] != CLASS_DBE) $fatal(1, "code table: codeword collision");
      frame_class[code] = CLASS_CLEAN;
      frame_data[code]  = d;
      for (int b = 0; b < 16; b++) begin
        logic [15:0] near = code ^ (16'h1 << b);
        if (frame_class[near] != CLASS_DBE) $fatal(1, "code table: distance below 3");
        frame_class[near] = CLASS_SBE;
        frame_data[near]  = d;
      end
    end
  endfunction

  function automatic logic [10:0] data_word(input bit l1a, input bit bcr, input bit ecr,
                                            input bit tpulse, input bit calib, input bit wvalid,
                                            input bit wfirst, input logic [3:0] nibble);
    return {nibble, wfirst, wvalid, calib, tpulse, ecr, bcr, l1a};
  endfunction

  // ---------------------------------------------------------------------------
  // Reference model state
  // ---------------------------------------------------------------------------
  // Crossings are counted as plain integers from the first strobe after
  // reset, and only their low 16 bits are compared with the design.
  typedef struct {
    int          release_xing;
    logic [15:0] trig;
    logic [15:0] first;
    logic [2:0]  len;
  } entry_t;

  bit            m_run;
  int            m_phase;
  int            m_xing;
  int            m_bcid;
  bit            m_orbit;
  bit            m_locked;
  bit            m_bcr_pending;
  int            m_hist            [int];
  logic   [23:0] m_evcnt;
  int            m_cnt_sbe;
  int            m_cnt_dbe;
  int            m_cnt_write;
  int            m_cnt_orbit;
  int            m_cnt_strobe;
  bit            m_flag_dbe;
  bit            m_flag_write;
  bit            m_flag_orbit;
  bit            m_flag_strobe;
  bit            m_strobe_err;
  bit            m_strobe_wrong;

  // Regional readout requests, section 18.1
  typedef struct {
    int          release_xing;
    logic [15:0] trig;
    logic [3:0]  mask;
    bit          floss;
  } r3_entry_t;

  r3_entry_t     r3_queue          [$];
  int            r3_last_release;
  bit            r3_last_valid;
  bit            r3_pending;
  logic   [ 3:0] r3_pending_mask;
  bit            r3_pending_floss;
  bit            m_r3_floss;
  logic   [23:0] m_r3_num;
  int            m_cnt_r3_mask;
  bit            m_flag_r3_mask;
  bit            exp_r3;
  r3_entry_t     exp_r3_entry;
  logic   [23:0] exp_r3_num;

  // Frame of the current crossing, decoded in phase 0 and stamped in phase 2
  bit            m_cmd_pending;
  logic   [10:0] m_cmd_data;

  // Release queues, one per type
  entry_t        m_queue           [TYPES] [$];
  int            m_last_release    [TYPES];
  bit            m_last_valid      [TYPES];

  // Failover state and counters, section 4.8, and the frames waiting for
  // their step two cycles after phase 0
  typedef struct {
    bit          valid[2];
    logic [15:0] frame[2];
    int          xing;
    longint      due;
  } step_t;

  step_t         f_steps           [$];
  int            f_active;
  bit            f_up              [2];
  int            f_clean_run       [2];
  int            f_bad_run         [2];
  bit            f_trusted;
  bit            f_offset;
  bit            f_prev_ok         [2];
  logic   [10:0] f_prev            [2];
  bit            f_seen_primary;
  bit            f_seen_enable;
  int            m_cnt_miss        [2];
  int            m_cnt_in_sbe      [2];
  int            m_cnt_in_dbe      [2];
  int            m_cnt_switch;
  int            m_cnt_subst;
  int            m_cnt_mismatch;

  // Event tallies and logs for the failover scenarios
  int            n_steps = 0;
  int            n_switch = 0;
  int            n_subst = 0;
  int            n_mismatch = 0;
  int            n_agree = 0;
  int            n_offset_set = 0;
  int            n_commit = 0;
  int            n_commit_move = 0;
  int            n_commit_kept = 0;
  int            n_commit_blocks_switch = 0;
  int            n_offset_blocks = 0;
  int            n_up_rise = 0;
  int            n_up_fall = 0;
  int            n_none = 0;
  int            n_used_class      [2] [2];
  int            f_switch_log      [$];
  bit            f_last_used;
  int            f_last_input;
  bit            f_last_corrected;
  int            f_subst_log       [$];

  // Write assembly
  bit            m_wr_active;
  int            m_wr_count;
  logic   [31:0] m_wr_word;

  // Expected outputs
  bit            exp_pulse         [TYPES];
  logic   [23:0] exp_l1id;
  logic   [15:0] exp_trig;
  logic   [15:0] exp_first;
  logic   [ 2:0] exp_len;
  bit            exp_wr_pending;
  int            exp_wr_xing;
  logic   [15:0] exp_wr_addr;
  logic   [15:0] exp_wr_data;
  bit            exp_read_pending;
  bit            exp_read_owned;
  longint        exp_read_deadline;
  logic   [15:0] exp_read_value;
  logic   [15:0] exp_read_addr;
  bit            hist_req_valid;
  int            hist_req_xing;

  // Stream frames. A crossing is stepped two cycles after its phase 0, the
  // first cycle in which a commit of its boundary is in force.
  typedef struct {
    int          first;
    int          len;
    logic [11:0] bcid;
    int          release_xing;
  } frame_t;

  int            s_step_xing   [$];
  int            s_step_bcid   [$];
  longint        s_step_cycle  [$];
  bit            s_open;
  int            s_first;
  int            s_first_bcid;
  frame_t        s_frames      [$];
  logic   [23:0] m_frame_num;
  bit            exp_str;
  frame_t        exp_str_frame;
  logic   [23:0] exp_str_num;

  // Frame data bit of each release type
  function automatic int type_bit(input int kind);
    case (kind)
      T_BCR:   return `CTC_FC_BCR;
      T_ECR:   return `CTC_FC_ECR;
      T_L1A:   return `CTC_FC_L1A;
      T_TP:    return `CTC_FC_TP;
      default: return `CTC_FC_CAL;
    endcase
  endfunction

  function automatic int sat_inc(input int value);
    return (value == CNT_MAX) ? value : value + 1;
  endfunction

  function automatic void model_reset();
    m_run         = 1'b0;
    m_phase       = 0;
    m_xing        = 0;
    m_bcid        = 0;
    m_orbit       = 1'b0;
    m_locked      = 1'b0;
    m_bcr_pending = 1'b0;
    m_hist.delete();
    m_evcnt       = '0;
    m_cnt_sbe     = 0;
    m_cnt_dbe     = 0;
    m_cnt_write   = 0;
    m_cnt_orbit   = 0;
    m_cnt_strobe  = 0;
    m_flag_dbe    = 1'b0;
    m_flag_write  = 1'b0;
    m_flag_orbit  = 1'b0;
    m_flag_strobe = 1'b0;
    m_strobe_err  = 1'b0;
    m_cmd_pending = 1'b0;
    f_steps.delete();
    f_active       = 0;
    f_up           = '{1'b1, 1'b1};
    f_clean_run    = '{0, 0};
    f_bad_run      = '{0, 0};
    f_trusted      = 1'b0;
    f_offset       = 1'b0;
    f_prev_ok      = '{1'b0, 1'b0};
    f_seen_primary = CFG_RESET.primary;
    f_seen_enable  = CFG_RESET.failover_en;
    clear_failover_counters();
    m_wr_active   = 1'b0;
    m_wr_count    = 0;
    for (int t = 0; t < TYPES; t++) begin
      m_queue[t].delete();
      m_last_valid[t] = 1'b0;
      exp_pulse[t]    = 1'b0;
    end
    exp_wr_pending   = 1'b0;
    exp_read_pending = 1'b0;
    hist_req_valid   = 1'b0;
    s_step_xing.delete();
    s_step_bcid.delete();
    s_step_cycle.delete();
    s_open = 1'b0;
    s_frames.delete();
    m_frame_num = '0;
    exp_str     = 1'b0;
    r3_queue.delete();
    r3_last_valid    = 1'b0;
    r3_pending       = 1'b0;
    m_r3_floss       = 1'b0;
    m_r3_num         = '0;
    m_cnt_r3_mask    = 0;
    m_flag_r3_mask   = 1'b0;
    exp_r3           = 1'b0;
  endfunction

  function automatic logic [15:0] model_register(input logic [15:0] addr);
    case (addr)
      16'h0200:
      return {
        9'd0, m_flag_r3_mask, m_flag_write, m_flag_dbe, m_flag_orbit, m_flag_strobe, m_locked, m_run
      };
      16'h0201: return m_cnt_sbe[15:0];
      16'h0202: return m_cnt_dbe[15:0];
      16'h0203: return m_cnt_write[15:0];
      16'h0204: return m_cnt_orbit[15:0];
      16'h0205: return m_cnt_strobe[15:0];
      16'h0206: return m_bcid[15:0];
      16'h0207: return m_evcnt[15:0];
      16'h0208: return {8'd0, m_evcnt[23:16]};
      16'h0209: return m_xing[15:0];
      16'h020A: return m_frame_num[15:0];
      16'h020B: return {8'd0, m_frame_num[23:16]};
      16'h020C: return m_r3_num[15:0];
      16'h020D: return {8'd0, m_r3_num[23:16]};
      16'h020E: return m_cnt_r3_mask[15:0];
      16'h0250:
      return {
        10'd0,
        f_offset,
        f_trusted || f_active == 1,
        f_trusted || f_active == 0,
        f_up[1],
        f_up[0],
        f_active == 1
      };
      16'h0251: return m_cnt_miss[0][15:0];
      16'h0252: return m_cnt_in_sbe[0][15:0];
      16'h0253: return m_cnt_in_dbe[0][15:0];
      16'h0254: return m_cnt_miss[1][15:0];
      16'h0255: return m_cnt_in_sbe[1][15:0];
      16'h0256: return m_cnt_in_dbe[1][15:0];
      16'h0257: return m_cnt_switch[15:0];
      16'h0258: return m_cnt_subst[15:0];
      16'h0259: return m_cnt_mismatch[15:0];
      default: return 16'h0;
    endcase
  endfunction

  function automatic bit owned(input logic [15:0] addr);
    return (addr >= 16'h0200 && addr <= 16'(REG_LAST)) ||
        (addr >= 16'(FO_FIRST) && addr <= 16'(FO_LAST));
  endfunction

  function automatic void clear_failover_counters();
    m_cnt_miss     = '{0, 0};
    m_cnt_in_sbe   = '{0, 0};
    m_cnt_in_dbe   = '{0, 0};
    m_cnt_switch   = 0;
    m_cnt_subst    = 0;
    m_cnt_mismatch = 0;
  endfunction

  // Step of one crossing, section 4.8: choice, counters, trust, health and
  // the active input, with the settings in force in the step
  function automatic void failover_step(input step_t step);
    byte         kind        [2];
    logic [10:0] data        [2];
    bit          usable      [2];
    int          standby = 1 - f_active;
    int          order_input [4];
    byte         order_kind  [4];
    bit          used = 1'b0;
    int          used_input = 0;
    bit          used_corrected = 1'b0;
    bit          mismatch;
    bit          agreement;
    bit          commit;
    int          next_active;

    n_steps++;
    for (int i = 0; i < 2; i++) begin
      kind[i] = step.valid[i] ? frame_class[step.frame[i] ^ FRAME_XOR] : CLASS_MISS;
      usable[i] = (kind[i] == CLASS_CLEAN || kind[i] == CLASS_SBE);
      data[i] = usable[i] ? frame_data[step.frame[i] ^ FRAME_XOR][10:0] : 11'h0;
    end

    // Frame choice, first candidate that exists
    order_input = '{f_active, standby, f_active, standby};
    order_kind  = '{CLASS_CLEAN, CLASS_CLEAN, CLASS_SBE, CLASS_SBE};
    for (int k = 0; k < 4; k++) begin
      int i = order_input[k];
      if (!used && kind[i] == order_kind[k] && (i == f_active || (f_up[i] && f_trusted))) begin
        used           = 1'b1;
        used_input     = i;
        used_corrected = (order_kind[k] == CLASS_SBE);
      end
    end

    f_last_used      = used;
    f_last_input     = used_input;
    f_last_corrected = used_corrected;

    // Counters
    if (used) begin
      n_used_class[used_input][used_corrected]++;
      if (used_corrected) begin
        m_cnt_sbe = sat_inc(m_cnt_sbe);
        n_sbe++;
      end
      if (used_input != f_active) begin
        m_cnt_subst = sat_inc(m_cnt_subst);
        n_subst++;
        f_subst_log.push_back(step.xing);
      end
    end else begin
      n_none++;
      m_r3_floss = 1'b1;
      if (kind[0] == CLASS_DBE || kind[1] == CLASS_DBE) begin
        m_cnt_dbe  = sat_inc(m_cnt_dbe);
        m_flag_dbe = 1'b1;
        n_dbe++;
      end
    end
    for (int i = 0; i < 2; i++) begin
      if (kind[i] == CLASS_MISS) m_cnt_miss[i] = sat_inc(m_cnt_miss[i]);
      if (kind[i] == CLASS_SBE) m_cnt_in_sbe[i] = sat_inc(m_cnt_in_sbe[i]);
      if (kind[i] == CLASS_DBE) m_cnt_in_dbe[i] = sat_inc(m_cnt_in_dbe[i]);
    end

    // Agreement and trust
    mismatch  = usable[0] && usable[1] && data[0] != data[1];
    agreement = kind[0] == CLASS_CLEAN && kind[1] == CLASS_CLEAN && data[0] == data[1] &&
        data[0] != 11'h0 && f_prev_ok[0] && f_prev_ok[1] && f_prev[0] != data[0] &&
        f_prev[1] != data[0];
    if (mismatch) begin
      m_cnt_mismatch = sat_inc(m_cnt_mismatch);
      n_mismatch++;
      f_trusted = 1'b0;
      for (int i = 0; i < 2; i++) begin
        if (data[i] != 11'h0 && f_prev_ok[1-i] && data[i] == f_prev[1-i]) begin
          if (!f_offset) n_offset_set++;
          f_offset = 1'b1;
        end
      end
    end else if (agreement) begin
      n_agree++;
      f_trusted = 1'b1;
      f_offset  = 1'b0;
    end
    for (int i = 0; i < 2; i++) begin
      f_prev_ok[i] = usable[i];
      f_prev[i]    = data[i];
    end

    // Health
    for (int i = 0; i < 2; i++) begin
      bit was_up = f_up[i];
      if (kind[i] == CLASS_CLEAN) begin
        f_bad_run[i] = 0;
        if (f_clean_run[i] < 255) f_clean_run[i]++;
        if (f_clean_run[i] >= cfg.limit) f_up[i] = 1'b1;
      end else begin
        f_clean_run[i] = 0;
        if (f_bad_run[i] < 255) f_bad_run[i]++;
        if (f_bad_run[i] >= cfg.limit) f_up[i] = 1'b0;
      end
      if (!was_up && f_up[i]) n_up_rise++;
      if (was_up && !f_up[i]) n_up_fall++;
    end

    // Active input: a commit of this boundary wins over a switch, and no
    // switch is made onto a standby seen one crossing apart (OFFSET as this
    // step leaves it)
    commit = (cfg.primary != f_seen_primary) || (f_seen_enable && !cfg.failover_en);
    next_active = f_active;
    if (commit) begin
      n_commit++;
      if (f_up[cfg.primary]) next_active = cfg.primary;
      if (next_active != f_active) n_commit_move++;
      else if (cfg.primary != f_active) n_commit_kept++;
      if (cfg.failover_en && !f_up[f_active] && f_up[standby] && !f_offset &&
          next_active == f_active)
        n_commit_blocks_switch++;
    end else if (cfg.failover_en && !f_up[f_active] && f_up[standby]) begin
      if (!f_offset) next_active = standby;
      else n_offset_blocks++;
    end
    if (next_active != f_active) begin
      m_cnt_switch = sat_inc(m_cnt_switch);
      n_switch++;
      f_switch_log.push_back(step.xing);
      f_clean_run = '{0, 0};
      f_bad_run   = '{0, 0};
    end
    f_active       = next_active;
    f_seen_primary = cfg.primary;
    f_seen_enable  = cfg.failover_en;

    if (verbose)
      $display("[%0d] model step %0d kinds %0d %0d used %b from %0d active %0d up %b%b trusted %b",
               cycle, step.xing, kind[0], kind[1], used, used_input, f_active, f_up[1], f_up[0],
               f_trusted);
    model_frame(used, data[used_input], step.xing);
  endfunction

  // Commands and write assembly of the used frame, sections 4.2 and 4.3
  function automatic void model_frame(input bit used, input logic [10:0] data, input int step_xing);
    bit nibble_frame;
    bit r3_frame;
    bit r3_accepted;
    m_cmd_pending = used;
    m_cmd_data    = data;

    // R3: WR_FIRST without WR_VALID, accepted with a nonzero mask
    r3_frame    = used && data[`CTC_FC_WR_FIRST] && !data[`CTC_FC_WR_VALID];
    r3_accepted = r3_frame && data[10:7] != 4'h0;
    if (r3_frame && !r3_accepted) begin
      m_cnt_r3_mask  = sat_inc(m_cnt_r3_mask);
      m_flag_r3_mask = 1'b1;
      n_r3_mask_err++;
      if (m_wr_active) n_r3_break++;
    end
    if (r3_accepted) begin
      r3_pending       = 1'b1;
      r3_pending_mask  = data[10:7];
      r3_pending_floss = m_r3_floss;
      m_r3_floss       = 1'b0;
      if (m_wr_active) begin
        n_r3_paused++;
        n_r3_pause_position[m_wr_count]++;
      end
    end

    // Addressed write assembly
    nibble_frame = used && data[`CTC_FC_WR_VALID];
    if (nibble_frame && data[`CTC_FC_WR_FIRST]) begin
      if (m_wr_active) write_error();
      m_wr_active = 1'b1;
      m_wr_count  = 1;
      m_wr_word   = {28'd0, data[10:7]};
    end else if (nibble_frame) begin
      if (m_wr_active) begin
        m_wr_word = {m_wr_word[27:0], data[10:7]};
        m_wr_count++;
        if (m_wr_count == 8) begin
          m_wr_active = 1'b0;
          if (check_cmds) begin
            if (exp_wr_pending) fail("write completes while another is pending");
            exp_wr_pending = 1'b1;
            exp_wr_xing    = step_xing;
            exp_wr_addr    = m_wr_word[31:16];
            exp_wr_data    = m_wr_word[15:0];
          end
        end
      end else begin
        write_error();
      end
    end else if (m_wr_active && !r3_accepted) begin
      write_error();
      m_wr_active = 1'b0;
    end
  endfunction

  function automatic void write_error();
    m_cnt_write  = sat_inc(m_cnt_write);
    m_flag_write = 1'b1;
    n_write_err++;
  endfunction

  // Stamps and releases of one step, sections 4.4 to 4.6, with the settings
  // in force in the step
  function automatic void model_release(input int step_xing);
    int delay[TYPES];
    delay[T_BCR] = cfg.skew_sel[0] ? cfg.skew_b : cfg.skew_a;
    delay[T_ECR] = cfg.skew_sel[1] ? cfg.skew_b : cfg.skew_a;
    delay[T_L1A] = cfg.l1a_delay;
    delay[T_TP]  = cfg.skew_sel[2] ? cfg.skew_b : cfg.skew_a;
    delay[T_CAL] = cfg.skew_sel[3] ? cfg.skew_b : cfg.skew_a;

    if (m_cmd_pending) begin
      for (int t = 0; t < TYPES; t++) begin
        if (m_cmd_data[type_bit(t)]) begin
          entry_t entry;
          int     target = step_xing + delay[t];
          entry.release_xing = target;
          if (m_last_valid[t] && m_last_release[t] + 1 > target)
            entry.release_xing = m_last_release[t] + 1;
          entry.trig = 16'(target - cfg.latency);
          entry.first = 16'(target - cfg.latency - cfg.win_pre);
          entry.len = cfg.win_len;
          m_last_release[t] = entry.release_xing;
          m_last_valid[t] = 1'b1;
          m_queue[t].push_back(entry);
        end
      end
      m_cmd_pending = 1'b0;
    end

    // R3 stamps, with the L1A delay and R3_LATENCY in force in the step
    if (r3_pending) begin
      r3_entry_t entry;
      int        target = step_xing + cfg.l1a_delay;
      entry.release_xing = target;
      if (r3_last_valid && r3_last_release + 1 > target) entry.release_xing = r3_last_release + 1;
      entry.trig  = 16'(target - cfg.r3_latency);
      entry.mask  = r3_pending_mask;
      entry.floss = r3_pending_floss;
      r3_last_release = entry.release_xing;
      r3_last_valid = 1'b1;
      r3_queue.push_back(entry);
      r3_pending = 1'b0;
      if (r3_queue.size() > n_r3_queue_max) n_r3_queue_max = r3_queue.size();
    end
    exp_r3 = 1'b0;
    if (r3_queue.size() != 0) begin
      if (r3_queue[0].release_xing < step_xing && check_cmds) fail("model: R3 missed its crossing");
      if (r3_queue[0].release_xing == step_xing) begin
        exp_r3_entry = r3_queue.pop_front();
        exp_r3       = 1'b1;
        exp_r3_num   = m_r3_num;
        m_r3_num     = m_r3_num + 1'b1;
      end
    end

    for (int t = 0; t < TYPES; t++) begin
      exp_pulse[t] = 1'b0;
      if (m_queue[t].size() != 0) begin
        if (m_queue[t][0].release_xing < step_xing && check_cmds)
          fail($sformatf("model: type %0d missed its crossing", t));
        if (m_queue[t][0].release_xing == step_xing) exp_pulse[t] = 1'b1;
      end
    end

    // BCR, ECR, L1A, TP, CAL
    if (exp_pulse[T_BCR]) begin
      void'(m_queue[T_BCR].pop_front());
      if (m_locked && m_bcid == BCID_LAST) n_bcr_in_step++;
      if (m_locked && m_bcid != BCID_LAST) begin
        m_cnt_orbit  = sat_inc(m_cnt_orbit);
        m_flag_orbit = 1'b1;
        n_orbit_err++;
      end
      m_locked      = 1'b1;
      m_bcr_pending = 1'b1;
    end
    if (exp_pulse[T_ECR]) begin
      void'(m_queue[T_ECR].pop_front());
      m_evcnt = cfg.ecr_reset;
    end
    if (exp_pulse[T_L1A]) begin
      entry_t entry = m_queue[T_L1A].pop_front();
      exp_l1id  = m_evcnt;
      exp_trig  = entry.trig;
      exp_first = entry.first;
      exp_len   = entry.len;
      m_evcnt   = m_evcnt + 1'b1;
    end
    if (exp_pulse[T_TP]) void'(m_queue[T_TP].pop_front());
    if (exp_pulse[T_CAL]) void'(m_queue[T_CAL].pop_front());
    for (int t = 0; t < TYPES; t++) begin
      if (exp_pulse[t]) n_releases[t]++;
      if (m_queue[t].size() > max_queue) max_queue = m_queue[t].size();
    end
  endfunction

  // Step of one crossing, section 4.7. Frames open and close only where the
  // BCID is a multiple of the frame length.
  function automatic void stream_step(input int xing_index, input int bcid_value);
    if (bcid_value % FRAME_XINGS != 0) return;
    if (s_open) begin
      frame_t frame;
      frame.first        = s_first;
      frame.len          = xing_index - s_first;
      frame.bcid         = 12'(s_first_bcid);
      frame.release_xing = xing_index - 1 + STREAM_LAG;
      if (frame.len < 1 || frame.len > FRAME_XINGS)
        fail($sformatf("model: frame from %0d has %0d crossings", s_first, frame.len));
      s_frames.push_back(frame);
      if (!cfg.stream_en) n_str_stops++;
    end else if (cfg.stream_en) begin
      n_str_starts++;
    end
    s_open       = cfg.stream_en;
    s_first      = xing_index;
    s_first_bcid = bcid_value;
  endfunction

  // Stream request due in the crossing that just began
  function automatic void stream_release();
    exp_str = 1'b0;
    if (s_frames.size() == 0) return;
    if (s_frames[0].release_xing < m_xing) fail("model: stream request missed its crossing");
    if (s_frames[0].release_xing == m_xing) begin
      exp_str_frame = s_frames.pop_front();
      exp_str       = 1'b1;
      exp_str_num   = m_frame_num;
      m_frame_num   = m_frame_num + 1'b1;
    end
  endfunction

  // Time base of one port cycle, section 2
  function automatic void model_cycle();
    bit new_crossing = 1'b0;
    m_orbit      = 1'b0;
    m_strobe_err = 1'b0;
    if (!m_run) begin
      if (bc_strobe) begin
        m_run        = 1'b1;
        m_phase      = 0;
        m_xing       = 0;
        m_bcid       = 0;
        new_crossing = 1'b1;
      end
    end else begin
      bit last = (m_phase == PHASES - 1);
      if (bc_strobe != last) begin
        m_cnt_strobe  = sat_inc(m_cnt_strobe);
        m_flag_strobe = 1'b1;
        m_strobe_err   = 1'b1;
        m_strobe_wrong = bc_strobe;
        n_strobe_err++;
      end
      if (bc_strobe || last) begin
        m_phase = 0;
        m_xing++;
        m_bcid = (m_bcr_pending || m_bcid == BCID_LAST) ? 0 : m_bcid + 1;
        m_bcr_pending = 1'b0;
        new_crossing = 1'b1;
      end else begin
        m_phase++;
      end
    end

    if (new_crossing) begin
      if (verbose)
        $display(
            "[%0d] model crossing %0d bcid %0d frames %b %h %b %h",
            cycle,
            m_xing,
            m_bcid,
            fcmd_valid,
            fcmd_frame,
            fcmd_b_valid,
            fcmd_b_frame
        );
      m_orbit = (m_bcid == 0);
      m_hist[m_xing] = m_bcid;
      s_step_xing.push_back(m_xing);
      s_step_bcid.push_back(m_bcid);
      s_step_cycle.push_back(cycle + 2);
      stream_release();
      if (exp_wr_pending && check_cmds) fail("write not applied in its decode crossing");
      exp_wr_pending = 1'b0;
      begin
        step_t step;
        step.valid = '{fcmd_valid, fcmd_b_valid};
        step.frame = '{fcmd_frame, fcmd_b_frame};
        step.xing  = m_xing;
        step.due   = cycle + 2;
        f_steps.push_back(step);
      end
    end
    // Every crossing gets one step, also one cut short by a strobe
    while (f_steps.size() != 0 && f_steps[0].due == cycle) begin
      step_t step = f_steps.pop_front();
      failover_step(step);
      model_release(step.xing);
    end
    while (s_step_cycle.size() != 0 && s_step_cycle[0] == cycle) begin
      void'(s_step_cycle.pop_front());
      stream_step(s_step_xing.pop_front(), s_step_bcid.pop_front());
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Monitor and scoreboard
  // ---------------------------------------------------------------------------
  // At each edge the outputs of the cycle that ends are checked first, then
  // the model takes that cycle's inputs.
  always @(posedge clk) begin
    cycle++;
    if (cycle > max_cycles) begin
      $error("TEST FAILED tb_timing %s: watchdog after %0d cycles", test_name, cycle);
      $fatal(1);
    end

    // Time base, describing the previous port cycle
    if (dut_ready) check_outputs();

    // Inputs of the cycle
    if (!rst_n) begin
      model_reset();
      dut_ready = 1'b1;
    end else begin
      if (reg_rd) begin
        if (exp_read_pending) fail("testbench: second read outstanding");
        exp_read_pending  = 1'b1;
        exp_read_owned    = owned(reg_addr);
        exp_read_addr     = reg_addr;
        exp_read_value    = model_register(reg_addr);
        exp_read_deadline = cycle + REG_TIMEOUT - 1;
      end
      // An event in the cycle of the clear is still counted
      if (clear) begin
        clear_failover_counters();
        m_cnt_sbe     = 0;
        m_cnt_dbe     = 0;
        m_cnt_write   = 0;
        m_cnt_orbit   = 0;
        m_cnt_strobe  = 0;
        m_flag_dbe    = 1'b0;
        m_flag_write  = 1'b0;
        m_flag_orbit  = 1'b0;
        m_flag_strobe = 1'b0;
        m_cnt_r3_mask  = 0;
        m_flag_r3_mask = 1'b0;
      end
      model_cycle();
    end

    // Next history request, within the 32 crossings the ring keeps
    hist_req_valid = 1'b0;
    if (m_run) begin
      int back;
      back = $urandom_range(31);
      if (m_xing - back >= 0) begin
        hist_req_valid = 1'b1;
        hist_req_xing  = m_xing - back;
      end
    end
    hist_xing <= hist_req_valid ? 16'(hist_req_xing) : 16'($urandom);
  end

  function automatic void check_outputs();
    checks++;
    if (run !== m_run) fail($sformatf("o_run %b expected %b", run, m_run));
    if (orbit !== m_orbit) fail($sformatf("o_orbit %b expected %b", orbit, m_orbit));

    // Irregular strobe, flagged with phase 0 of the crossing it starts
    if (strobe_err !== m_strobe_err) begin
      fail($sformatf("o_strobe_err %b expected %b", strobe_err, m_strobe_err));
    end else if (m_strobe_err) begin
      if (m_strobe_wrong) n_strobe_wrong++;
      else n_strobe_missing++;
    end
    if (m_run) begin
      if (phase !== 4'(m_phase)) fail($sformatf("o_phase %0d expected %0d", phase, m_phase));
      if (xing !== 16'(m_xing)) fail($sformatf("o_xing %0d expected %0d", xing, 16'(m_xing)));
      if (bcid !== 12'(m_bcid)) fail($sformatf("o_bcid %0d expected %0d", bcid, m_bcid));
    end

    // BCID history
    if (hist_req_valid) begin
      checks++;
      n_hist++;
      if (hist_bcid !== 12'(m_hist[hist_req_xing]))
        fail($sformatf(
             "o_hist_bcid of crossing %0d is %0d expected %0d",
             hist_req_xing,
             hist_bcid,
             m_hist[hist_req_xing]
             ));
    end

    // Releases decided in the previous cycle
    if (check_cmds) begin
      checks++;
      if (l1a_valid !== exp_pulse[T_L1A] || tp !== exp_pulse[T_TP] || cal !== exp_pulse[T_CAL])
        fail($sformatf(
             "pulses l1a %b tp %b cal %b expected %b %b %b",
             l1a_valid,
             tp,
             cal,
             exp_pulse[T_L1A],
             exp_pulse[T_TP],
             exp_pulse[T_CAL]
             ));
      if (l1a_valid === 1'b1 && exp_pulse[T_L1A]) begin
        checks++;
        if (l1a_l1id !== exp_l1id || l1a_trig !== exp_trig || l1a_first !== exp_first ||
            l1a_len !== exp_len)
          fail($sformatf(
               "L1A %h T %0d F %0d len %0d expected %h T %0d F %0d len %0d",
               l1a_l1id,
               l1a_trig,
               l1a_first,
               l1a_len,
               exp_l1id,
               exp_trig,
               exp_first,
               exp_len
               ));
      end
    end
    // R3 release, in the cycle of an L1A released in the same crossing
    if (check_cmds) begin
      checks++;
      if (r3_valid !== exp_r3) begin
        fail($sformatf("R3 pulse %b expected %b", r3_valid, exp_r3));
      end else if (exp_r3) begin
        checks++;
        n_r3++;
        if (exp_r3_entry.floss) n_r3_floss++;
        if (exp_pulse[T_L1A]) n_r3_with_l1a++;
        if (r3_trig !== exp_r3_entry.trig || r3_mask !== exp_r3_entry.mask ||
            r3_num !== exp_r3_num || r3_floss !== exp_r3_entry.floss)
          fail($sformatf(
               "R3 num %0d T %0d mask %h floss %b expected num %0d T %0d mask %h floss %b",
               r3_num,
               r3_trig,
               r3_mask,
               r3_floss,
               exp_r3_num,
               exp_r3_entry.trig,
               exp_r3_entry.mask,
               exp_r3_entry.floss
               ));
      end
    end
    for (int t = 0; t < TYPES; t++) exp_pulse[t] = 1'b0;
    exp_r3 = 1'b0;

    // Stream requests, one pulse at (r, 1) in every regime of the strobe
    checks++;
    if (str_valid !== exp_str) begin
      fail($sformatf("stream pulse %b expected %b", str_valid, exp_str));
    end else if (exp_str) begin
      checks++;
      if (str_first !== 16'(exp_str_frame.first) || str_len !== 3'(exp_str_frame.len) ||
          str_bcid !== exp_str_frame.bcid || str_num !== exp_str_num)
        fail($sformatf(
             "stream F %0d len %0d BCID %0d num %0d expected F %0d len %0d BCID %0d num %0d",
             str_first,
             str_len,
             str_bcid,
             str_num,
             16'(exp_str_frame.first),
             exp_str_frame.len,
             exp_str_frame.bcid,
             exp_str_num
             ));
      n_str++;
      if (exp_str_frame.len <= FRAME_XINGS) n_str_len[exp_str_frame.len]++;
      if (exp_str_num >= 24'h10000) n_str_high++;
      if (exp_str_num == 0) n_str_zero++;
    end
    exp_str = 1'b0;

    // Addressed writes, one pulse inside the decode crossing of frame 8
    if (wr_valid === 1'b1 && check_cmds) begin
      checks++;
      if (!exp_wr_pending) fail("unexpected write pulse");
      else if (m_xing != exp_wr_xing || m_phase > 7)
        fail("write pulse outside its decode crossing");
      else if (wr_addr !== exp_wr_addr || wr_data !== exp_wr_data)
        fail($sformatf("write %h=%h expected %h=%h", wr_addr, wr_data, exp_wr_addr, exp_wr_data));
      else n_writes++;
      exp_wr_pending = 1'b0;
    end else if (wr_valid !== 1'b0 && wr_valid !== 1'b1) begin
      fail("m_wr_valid unknown");
    end

    // Register bus
    if (reg_ack === 1'b1) begin
      checks++;
      if (!exp_read_pending || !exp_read_owned) fail("acknowledge without an owned request");
      else if (reg_rdata !== exp_read_value && check_cmds)
        fail($sformatf("register %h read %h expected %h", exp_read_addr, reg_rdata, exp_read_value
             ));
      else n_reads++;
      exp_read_pending = 1'b0;
    end else begin
      if (reg_ack !== 1'b0) fail("o_reg_ack unknown");
      if (reg_rdata !== 16'h0) fail("o_reg_rdata not zero without an acknowledge");
      if (exp_read_pending && cycle >= exp_read_deadline) begin
        if (exp_read_owned) fail($sformatf("no acknowledge for register %h", exp_read_addr));
        else n_reads_foreign++;
        exp_read_pending = 1'b0;
      end
    end

  endfunction

  // ---------------------------------------------------------------------------
  // Driver
  // ---------------------------------------------------------------------------
  // Configuration changes only in phase 2, the cycle in which a commit
  // switches the active values, and reads and clears only in phases 5 to 9.
  int            reset_hold = 0;
  bit            in_reset = 1'b0;
  bit            read_after_reset = 1'b0;
  longint        read_free_at = 0;
  logic   [15:0] read_queue              [$];
  bit            clear_request = 1'b0;
  bit            cfg_request = 1'b0;
  bit            cfg_at_orbit = 1'b0;
  cfg_t          cfg_next;
  int            drive_phase = 0;
  int            clear_phase = 9;
  bit            watch_status = 1'b0;

  // Input B stays at valid low unless a frame is given for it
  task automatic drive_cycle(input bit strobe, input bit fvalid, input logic [15:0] frame,
                             input bit bvalid = 1'b0, input logic [15:0] bframe = 16'h0);
    @(posedge clk);
    bc_strobe    <= strobe;
    fcmd_valid   <= fvalid;
    fcmd_frame   <= frame;
    fcmd_b_valid <= bvalid;
    fcmd_b_frame <= bvalid ? bframe : 16'($urandom);
    reg_rd     <= 1'b0;
    reg_addr   <= 16'($urandom);
    clear      <= 1'b0;

    if (reset_hold > 0) begin
      rst_n <= 1'b0;
      reset_hold--;
      in_reset = 1'b1;
      cfg <= CFG_RESET;
      return;
    end
    rst_n <= 1'b1;
    if (in_reset) begin
      in_reset = 1'b0;
      if (read_after_reset) begin
        reg_rd   <= 1'b1;
        reg_addr <= $urandom_range(1) ? 16'h0200 + 16'($urandom_range(REG_LAST - 16'h0200)) :
            16'(FO_FIRST + $urandom_range(FO_LAST - FO_FIRST));
        read_free_at = cycle + 2;
      end
      return;
    end

    if (cfg_request && drive_phase == 2 && (!cfg_at_orbit || orbit)) begin
      cfg <= cfg_next;
      cfg_request = 1'b0;
    end
    if (watch_status && drive_phase == 5 && cycle >= read_free_at) begin
      reg_rd   <= 1'b1;
      reg_addr <= 16'(FO_FIRST);
      read_free_at = cycle + 3;
    end else if (drive_phase >= 5 && drive_phase <= 8 && read_queue.size() != 0 &&
        cycle >= read_free_at && $urandom_range(
            3
        ) == 0) begin
      logic [15:0] addr = read_queue.pop_front();
      reg_rd   <= 1'b1;
      reg_addr <= addr;
      read_free_at = cycle + (owned(addr) ? 3 : REG_TIMEOUT + 2);
    end else if (drive_phase == clear_phase && clear_request && cycle >= read_free_at) begin
      clear <= 1'b1;
      clear_request = 1'b0;
    end
  endtask

  // One regular crossing; other phases carry noise on the frame port
  task automatic crossing(input bit fvalid, input logic [15:0] frame);
    crossing2(fvalid, frame, 1'b0, 16'h0);
  endtask

  task automatic crossing2(input bit avalid, input logic [15:0] aframe, input bit bvalid,
                           input logic [15:0] bframe);
    for (int k = 0; k < PHASES; k++) begin
      drive_phase = k;
      if (k == 0) drive_cycle(1'b1, avalid, aframe, bvalid, bframe);
      else drive_cycle(1'b0, 1'($urandom), 16'($urandom), 1'($urandom), 16'($urandom));
    end
  endtask

  task automatic send(input logic [10:0] data, input logic [15:0] error_mask = 16'h0);
    crossing(1'b1, wire_code(data) ^ error_mask);
  endtask

  task automatic idle(input int crossings);
    repeat (crossings) crossing(1'b0, 16'($urandom));
  endtask

  task automatic read_all_status();
    for (int a = 16'h0200; a <= REG_LAST; a++) read_queue.push_back(16'(a));
    for (int a = FO_FIRST; a <= FO_LAST; a++) read_queue.push_back(16'(a));
  endtask

  // Crossings until every queued read has gone out and been answered
  task automatic drain_reads();
    while (read_queue.size() != 0 || exp_read_pending) crossing(1'b0, 16'($urandom));
    idle(1);
  endtask

  task automatic apply_reset(input int cycles, input bit read_first = 1'b1);
    reset_hold       = cycles;
    read_after_reset = read_first;
    read_queue.delete();
    clear_request = 1'b0;
    cfg_request   = 1'b0;
    n_resets++;
  endtask

  task automatic set_cfg(input cfg_t value, input bit at_orbit = 1'b0);
    cfg_next     = value;
    cfg_request  = 1'b1;
    cfg_at_orbit = at_orbit;
  endtask

  function automatic cfg_t random_cfg();
    cfg_t value;
    value.l1a_delay = 4'($urandom);
    value.skew_a    = 4'($urandom);
    value.skew_b    = 4'($urandom);
    value.skew_sel  = 4'($urandom);
    value.latency   = 9'($urandom_range(480, 16));
    value.win_len   = 3'($urandom_range(5, 1));
    value.win_pre   = 3'($urandom_range(value.win_len - 1));
    value.ecr_reset = 24'($urandom);
    value.stream_en = 1'($urandom);
    value.failover_en = CFG_RESET.failover_en;
    value.primary = CFG_RESET.primary;
    value.limit = CFG_RESET.limit;
    value.r3_latency = 9'($urandom_range(480, 16));
    return value;
  endfunction

  // Random command bits with no write field
  function automatic logic [10:0] random_cmds(input int percent);
    logic [10:0] data = '0;
    for (int b = 0; b < TYPES; b++) data[b] = ($urandom_range(99) < percent);
    return data;
  endfunction

  // Eight frames of one addressed write, with extra command bits
  task automatic send_write(input logic [15:0] addr, input logic [15:0] value,
                            input int cmd_percent = 0, input int error_position = -1);
    logic [31:0] word = {addr, value};
    for (int n = 0; n < 8; n++) begin
      logic [10:0] data = random_cmds(cmd_percent);
      logic [15:0] mask = (error_position >= 0) ? 16'(1 << ((error_position + n) % 16)) : 16'h0;
      data[`CTC_FC_WR_VALID] = 1'b1;
      data[`CTC_FC_WR_FIRST] = (n == 0);
      data[10:7] = word[31-4*n-:4];
      send(data, mask);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------
  task automatic start_run();
    apply_reset(3, 1'b0);
    for (int k = 0; k < 4; k++) drive_cycle(1'b0, 1'b0, 16'h0);
    // Frames before the first strobe are ignored
    for (int k = 0; k < 7; k++) drive_cycle(1'b0, 1'b1, wire_code(11'h01F));
  endtask

  // Every single and double error over many data words
  task automatic test_frame_code();
    logic [10:0] words[$];
    words = '{11'h000, 11'h7FF, 11'h555, 11'h2AA, 11'h01F, 11'h7E0};
    repeat (58) words.push_back(11'($urandom));
    start_run();
    foreach (words[w]) begin
      send(words[w]);
      for (int a = 0; a < 16; a++) send(words[w], 16'(1 << a));
      for (int a = 0; a < 16; a++)
      for (int b = a + 1; b < 16; b++) send(words[w], 16'((1 << a) | (1 << b)));
      read_queue.push_back(16'h0201);
      read_queue.push_back(16'h0202);
      read_queue.push_back(16'h0200);
    end
    // Nibbles corrected at every position
    for (int p = 0; p < 16; p++) send_write(16'($urandom), 16'($urandom), 30, p);
    read_all_status();
    drain_reads();
    idle(20);
  endtask

  // Write assembly and every kind of break
  task automatic test_writes();
    logic [10:0] data;
    start_run();
    idle(2);
    for (int i = 0; i < 20; i++) send_write(16'($urandom), 16'($urandom), 40);
    read_all_status();
    for (int cut = 1; cut < 8; cut++) begin
      for (int kind = 0; kind < 4; kind++) begin
        for (int n = 0; n < cut; n++) begin
          data = random_cmds(30);
          data[`CTC_FC_WR_VALID] = 1'b1;
          data[`CTC_FC_WR_FIRST] = (n == 0);
          data[10:7] = 4'($urandom);
          send(data);
        end
        case (kind)
          0: idle(1);
          1: send(data, 16'h0003);
          2: send(random_cmds(50) & 11'h01F);
          default: begin
            data = random_cmds(30);
            data[`CTC_FC_WR_VALID] = 1'b1;
            data[`CTC_FC_WR_FIRST] = 1'b1;
            send(data);
            // Breaking frame starts a sequence that is then left unfinished
            idle(1);
          end
        endcase
        // Stray nibble outside a sequence
        if (kind == 1) begin
          data = 11'h0;
          data[`CTC_FC_WR_VALID] = 1'b1;
          send(data);
        end
      end
      read_queue.push_back(16'h0203);
      read_queue.push_back(16'h0200);
      read_queue.push_back(16'h0202);
    end
    // Back-to-back writes, then one cut by a new first frame
    for (int i = 0; i < 4; i++) send_write(16'($urandom), 16'($urandom));
    data = 11'h0;
    data[`CTC_FC_WR_VALID] = 1'b1;
    data[`CTC_FC_WR_FIRST] = 1'b1;
    send(data);
    send_write(16'h1234, 16'hABCD);
    clear_request = 1'b1;
    idle(2);
    read_all_status();
    drain_reads();
    idle(20);
  endtask

  // Bunch counter, first-BCR lock, orbit errors and resynchronization
  task automatic test_bunch();
    cfg_t value;
    start_run();
    idle(3600);  // natural wrap from 3563 to 0
    read_all_status();
    drain_reads();
    // First BCR locks without an error
    send(data_word(0, 1, 0, 0, 0, 0, 0, 0));
    idle(30);
    read_all_status();
    drain_reads();
    // BCR exactly at 3563 gives no error; skew A of 5 on BCR
    value = CFG_RESET;
    value.skew_a = 4'd5;
    value.skew_sel = 4'hC;
    set_cfg(value, 1'b1);
    while (cfg_request) idle(1);
    for (int i = 0; i < 2; i++) begin
      // Decoded so that the release lands on BCID 3563
      while (bcid != 12'(BCID_LAST - 5 - 1)) crossing(1'b0, 16'h0);
      send(data_word(0, 1, 0, 0, 0, 0, 0, 0));
      idle(10);
    end
    read_all_status();
    drain_reads();
    // BCRs at wrong counts, with L1As and commits around them
    for (int i = 0; i < 12; i++) begin
      idle($urandom_range(40, 1));
      send(data_word(1, 1, 0, 0, 0, 0, 0, 0));
      if (i % 4 == 3) begin
        value = random_cfg();
        set_cfg(value, 1'b1);
      end
      read_queue.push_back(16'h0204);
      read_queue.push_back(16'h0206);
    end
    read_all_status();
    drain_reads();
    idle(20);
  endtask

  // BCID of the crossing before the one that a BCR released in crossing r
  // makes 0, for r and r+1 of the given lengths in cycles
  function automatic int bcid_before_zero(input int bcid_r, input int length,
                                          input int next_length);
    int ahead;
    if (length >= 3) ahead = 0;
    else if (length == 2 || next_length > 1) ahead = 1;
    else ahead = 2;
    return (bcid_r + ahead) % (BCID_LAST + 1);
  endfunction

  // BCRs released in crossings cut short by a wrong-phase strobe, placed on
  // both sides of the wrap. The last pattern has a second BCR in r+1, whose
  // crossing before the one made 0 is the one the first BCR made 0.
  task automatic test_bcr_cut();
    int lengths[6][2] = '{
        '{1, PHASES},
        '{2, PHASES},
        '{3, PHASES},
        '{PHASES, PHASES},
        '{1, 1},
        '{2, 2}
    };
    logic [10:0] bcr = data_word(0, 1, 0, 0, 0, 0, 0, 0);
    start_run();
    idle(3);
    send(bcr);
    idle(30);
    read_all_status();
    drain_reads();
    foreach (lengths[p]) begin
      int length = lengths[p][0];
      int next_length = lengths[p][1];
      bit second_bcr = (p == 5);
      int bcrs = second_bcr ? 2 : 1;
      int targets[4] = '{$urandom_range(199, 100), BCID_LAST - 2, BCID_LAST - 1, BCID_LAST};
      foreach (targets[i]) begin
        int    bcid_r = targets[i];
        int    errors_due = second_bcr;
        int    releases_before = n_releases[T_BCR];
        int    errors_before = n_orbit_err;
        int    at_last_before = n_bcr_in_step;
        string what = $sformatf("lengths %0d %0d from BCID %0d:", length, next_length, bcid_r);
        if (bcid_before_zero(bcid_r, length, next_length) != BCID_LAST) errors_due++;

        // Crossing r starts with BCID bcid_r
        while (bcid != 12'(bcid_r - 1)) crossing(1'b0, 16'h0);
        short_crossing(length, bcr);
        if (next_length < PHASES) short_crossing(next_length, second_bcr ? bcr : 11'h000);
        idle(6);
        expect_model(n_releases[T_BCR] - releases_before == bcrs, {what, " BCR releases"});
        expect_model(n_orbit_err - errors_before == errors_due, {what, " orbit errors"});
        expect_model(n_bcr_in_step - at_last_before == bcrs - errors_due, {what, " BCRs at 3563"});

        // Flag and count of this case alone
        read_queue.push_back(16'h0200);
        read_queue.push_back(16'h0204);
        read_queue.push_back(16'h0206);
        drain_reads();
        clear_request = 1'b1;
        while (clear_request) idle(1);
      end
    end
    read_all_status();
    drain_reads();
  endtask

  // Event counter rollover and ECR with L1A in one release crossing
  task automatic test_evcnt();
    cfg_t value;
    start_run();
    value = CFG_RESET;
    value.ecr_reset = 24'hFFFFF0;
    value.skew_a = 4'd3;
    value.skew_sel = 4'h0;
    value.l1a_delay = 4'd3;
    set_cfg(value);
    idle(2);
    // ECR and L1A decoded together, released together
    send(data_word(1, 0, 1, 0, 0, 0, 0, 0));
    for (int i = 0; i < 40; i++) begin
      send(data_word(1, 0, 0, 0, 0, 0, 0, 0));
      if (i % 8 == 0) begin
        read_queue.push_back(16'h0207);
        read_queue.push_back(16'h0208);
      end
    end
    idle(20);
    read_all_status();
    drain_reads();
    // ECR and L1A from different frames meeting in one release crossing
    value.skew_a = 4'd9;
    value.l1a_delay = 4'd2;
    value.ecr_reset = 24'hFFFFFE;
    set_cfg(value);
    idle(2);
    send(data_word(0, 0, 1, 0, 0, 0, 0, 0));
    idle(6);
    send(data_word(1, 0, 0, 0, 0, 0, 0, 0));
    send(data_word(1, 0, 0, 0, 0, 0, 0, 0));
    send(data_word(1, 0, 1, 0, 0, 0, 0, 0));
    idle(20);
    read_all_status();
    drain_reads();
    // Random mix of ECR and L1A with random reset values
    for (int i = 0; i < 300; i++) begin
      if (i % 50 == 0) begin
        value = random_cfg();
        value.ecr_reset = 24'hFFFFFF - 24'($urandom_range(8));
        set_cfg(value);
      end
      send(random_cmds(40) & 11'h006 | 11'($urandom_range(1)));
    end
    idle(20);
    read_all_status();
    drain_reads();
  endtask

  // Delay and skew changes under L1As at 1- and 2-crossing spacing
  task automatic test_delays();
    int   levels[$] = '{0, 1, 2, 7, 8, 13, 14, 15};
    cfg_t value;
    start_run();
    idle(2);
    foreach (levels[i]) begin
      foreach (levels[j]) begin
        for (int spacing = 1; spacing <= 2; spacing++) begin
          value = CFG_RESET;
          value.l1a_delay = 4'(levels[i]);
          value.skew_a = 4'(levels[j]);
          value.skew_b = 4'(levels[i]);
          value.skew_sel = 4'($urandom);
          value.latency = 9'($urandom_range(480, 16));
          value.win_len = 3'($urandom_range(5, 1));
          value.win_pre = 3'($urandom_range(value.win_len - 1));
          set_cfg(value);
          for (int n = 0; n < 18; n++) begin
            if (n % spacing == 0) send(random_cmds(60) | 11'h001);
            else idle(1);
          end
          // Swap the two levels under traffic
          value.l1a_delay = 4'(levels[j]);
          value.skew_a = 4'(levels[i]);
          value.skew_b = 4'(levels[j]);
          set_cfg(value);
          for (int n = 0; n < 18; n++) begin
            if (n % spacing == 0) send(random_cmds(60) | 11'h001);
            else idle(1);
          end
        end
      end
    end
    idle(20);
    read_all_status();
    drain_reads();
  endtask

  // Irregular strobes and counter saturation
  task automatic test_strobe();
    start_run();
    idle(3);
    for (int k = 1; k < PHASES; k++) begin
      // Early strobe at phase k restarts the counter
      for (int c = 0; c < k; c++) drive_cycle(c == 0, 1'b0, 16'h0);
      idle(4);
      send(random_cmds(80));
      idle(4);
      read_all_status();
      drain_reads();
    end
    for (int m = 0; m < 3; m++) begin
      // Missing strobe, then the strobe comes back in step
      for (int c = 0; c < PHASES; c++) drive_cycle(1'b0, 1'b0, 16'h0);
      idle(4);
      send(random_cmds(80));
      idle(4);
      read_all_status();
      drain_reads();
    end
    // Late strobe after a missing one
    for (int c = 0; c < PHASES + 3; c++) drive_cycle(1'b0, 1'b0, 16'h0);
    idle(4);
    clear_request = 1'b1;
    idle(2);
    read_all_status();
    drain_reads();
    // A strobe in every cycle saturates the count
    for (int c = 0; c < 66000; c++) drive_cycle(1'b1, 1'b0, 16'h0);
    idle(3);
    read_all_status();
    drain_reads();
    // Random strobes under traffic; commands near them are not specified
    check_cmds = 1'b0;
    for (int c = 0; c < 3000; c++) begin
      logic [10:0] data = random_cmds(50) & ~11'h002;
      drive_cycle($urandom_range(5) == 0, 1'b1, wire_code(data) ^ 16'($urandom_range(3) == 0));
    end
    apply_reset(2);
    idle(1);
    check_cmds = 1'b1;
    idle(3);
    send(random_cmds(100));
    idle(20);
    read_all_status();
    drain_reads();
  endtask

  // Reset in mid-traffic, with a read and a frame right after it
  task automatic test_reset();
    cfg_t value;
    start_run();
    for (int r = 0; r < 25; r++) begin
      int crossings = $urandom_range(40, 5);
      int lead_cycles = $urandom_range(9);
      value = random_cfg();
      set_cfg(value);
      for (int n = 0; n < crossings; n++) begin
        logic [10:0] data = random_cmds(40);
        if ($urandom_range(3) == 0) begin
          data[`CTC_FC_WR_VALID] = 1'b1;
          data[`CTC_FC_WR_FIRST] = ($urandom_range(7) == 0);
          data[10:7] = 4'($urandom);
        end
        send(data, ($urandom_range(9) == 0) ? 16'(1 << $urandom_range(15)) : 16'h0);
      end
      // Reset lands at a random phase of a crossing with traffic
      for (int c = 0; c < lead_cycles; c++) drive_cycle(c == 0, 1'b1, wire_code(11'h01F));
      apply_reset($urandom_range(3, 1));
      while (reset_hold > 0) drive_cycle(1'b0, 1'b1, wire_code(11'h01F));
      // The first strobe after reset carries a frame, sometimes in the
      // first cycle out of reset
      if (r % 2 == 0) begin
        drive_cycle(1'b0, 1'b1, wire_code(11'h01F));
        drive_cycle(1'b0, 1'b0, 16'h0);
      end
      send(11'h01F);
      send_write(16'($urandom), 16'($urandom), 30);
      read_all_status();
      drain_reads();
    end
    idle(20);
  endtask

  // Status registers, foreign addresses and clear
  task automatic test_regs();
    start_run();
    idle(2);
    read_all_status();
    read_all_status();
    read_queue.push_back(16'h021E);
    read_queue.push_back(16'h020F);
    read_queue.push_back(16'h01FF);
    read_queue.push_back(16'h0210);
    read_queue.push_back(16'h024F);
    read_queue.push_back(16'h025A);
    read_queue.push_back(16'h025F);
    read_queue.push_back(16'h8250);
    read_queue.push_back(16'h0000);
    drain_reads();
    for (int i = 0; i < 30; i++) begin
      send(random_cmds(50), ($urandom_range(2) == 0) ? 16'(3 << $urandom_range(14)) : 16'h0);
      send(random_cmds(50), 16'(1 << $urandom_range(15)));
      send(data_word(0, 0, 0, 0, 0, 1, 0, 4'($urandom)));
    end
    idle(5);
    read_all_status();
    drain_reads();
    clear_request = 1'b1;
    idle(2);
    read_all_status();
    drain_reads();
    idle(10);
  endtask

  // Frame, write and orbit counters held at their maximum
  task automatic test_saturate();
    start_run();
    idle(2);
    for (int n = 0; n < 66000; n++) begin
      // Corrected frame with a BCR and a stray nibble, then a dropped frame
      send(data_word(0, 1, 0, 0, 0, 1, 0, 4'($urandom)), 16'(1 << $urandom_range(15)));
      send(11'($urandom), 16'(3 << $urandom_range(14)));
      if (n % 8000 == 0) read_all_status();
    end
    read_all_status();
    drain_reads();
    clear_request = 1'b1;
    idle(2);
    read_all_status();
    drain_reads();
  endtask

  // Everything at once on regular strobes
  task automatic test_random();
    cfg_t value;
    start_run();
    for (int n = 0; n < 6000; n++) begin
      int choice = $urandom_range(99);
      if (n % 97 == 0) set_cfg(random_cfg(), $urandom_range(1));
      if (n % 53 == 0) read_all_status();
      if (n % 701 == 0) clear_request = 1'b1;
      if (choice < 8) send_write(16'($urandom), 16'($urandom), 30, $urandom_range(1) ? -1 : 3);
      else if (choice < 20) idle(1);
      else if (choice < 25)
        send(11'($urandom), 16'((1 << $urandom_range(15)) | (1 << $urandom_range(15))));
      else send(random_cmds(35), ($urandom_range(9) == 0) ? 16'(1 << $urandom_range(15)) : 16'h0);
      if (n == 3000) begin
        apply_reset(2);
        while (reset_hold > 0) drive_cycle(1'b0, 1'b0, 16'h0);
      end
    end
    idle(20);
    read_all_status();
    drain_reads();
  endtask

  // ---------------------------------------------------------------------------
  // Streaming scenarios
  // ---------------------------------------------------------------------------
  localparam logic [10:0] CMD_BCR = 11'h002;

  task automatic wait_cfg();
    while (cfg_request) idle(1);
  endtask

  // STREAM_EN switches at the boundary that a BCR makes, as at a commit
  task automatic stream_at_bcr(input bit enable);
    cfg_t value = cfg;
    value.stream_en = enable;
    set_cfg(value, 1'b1);
    send(CMD_BCR);
    wait_cfg();
  endtask

  task automatic read_frame_num();
    read_queue.push_back(16'h020A);
    read_queue.push_back(16'h020B);
  endtask

  // Frames of four crossings over a natural wrap, with traffic, clears and
  // delay changes that must leave them alone
  task automatic test_stream_basic();
    cfg_t value;
    start_run();
    idle(2);
    stream_at_bcr(1'b1);
    for (int n = 0; n < 4000; n++) begin
      if (n % 37 == 0) read_frame_num();
      if (n % 500 == 0) clear_request = 1'b1;
      if (n % 700 == 0) begin
        value = random_cfg();
        value.stream_en = 1'b1;
        set_cfg(value);
      end
      send(random_cmds(40) & ~CMD_BCR);
    end
    idle(STREAM_LAG + 4);
    read_all_status();
    drain_reads();
  endtask

  // BCRs at wrong counts end frames after 1 to 3 crossings, and a BCR in
  // every crossing gives one-crossing frames until the number passes 2^16
  task automatic test_stream_bcr();
    cfg_t value;
    start_run();
    idle(2);
    stream_at_bcr(1'b1);
    for (int i = 0; i < 300; i++) begin
      if (i % 30 == 0) begin
        value = random_cfg();
        value.stream_en = 1'b1;
        set_cfg(value);
      end
      idle($urandom_range(9));
      send(random_cmds(30) | CMD_BCR);
      if (i % 20 == 0) read_frame_num();
    end
    value = CFG_RESET;
    value.stream_en = 1'b1;
    set_cfg(value);
    idle(20);
    // BCR released exactly at 3563 keeps frames of four
    while (bcid != 12'(BCID_LAST - 1)) crossing(1'b0, 16'h0);
    send(CMD_BCR);
    idle(20);
    for (int n = 0; n < 66000; n++) begin
      send(CMD_BCR | (random_cmds(20) & 11'h01D));
      if (n % 4000 == 0) read_frame_num();
    end
    idle(STREAM_LAG + 4);
    read_all_status();
    drain_reads();
  endtask

  // STREAM_EN on and off at boundaries made by BCRs and by the wrap, then
  // changed in arbitrary crossings
  task automatic test_stream_enable();
    cfg_t value;
    start_run();
    idle(5);
    for (int i = 0; i < 16; i++) begin
      stream_at_bcr(i % 2 == 0 || $urandom_range(3) == 0);
      for (int n = $urandom_range(60, 3); n > 0; n--) send(random_cmds(30) & ~CMD_BCR);
      read_frame_num();
    end
    for (int i = 0; i < 2; i++) begin
      value = cfg;
      value.stream_en = !cfg.stream_en;
      set_cfg(value, 1'b1);
      while (cfg_request) send(random_cmds(20) & ~CMD_BCR);
      idle(30);
      read_all_status();
      drain_reads();
    end
    for (int i = 0; i < 200; i++) begin
      value = cfg;
      value.stream_en = 1'($urandom);
      set_cfg(value);
      for (int n = $urandom_range(8); n >= 0; n--) send(random_cmds(30));
    end
    idle(STREAM_LAG + 4);
    read_all_status();
    drain_reads();
  endtask

  // One crossing of the given length in cycles, frame in phase 0
  task automatic short_crossing(input int length, input logic [10:0] data = 11'h000);
    for (int c = 0; c < length; c++) begin
      drive_phase = c;
      drive_cycle(c == 0, c == 0, (c == 0) ? wire_code(data) : 16'($urandom));
    end
  endtask

  // Wrong-phase, missing and extra strobes around frame boundaries and a
  // commit boundary
  task automatic test_stream_strobe();
    start_run();
    idle(2);
    stream_at_bcr(1'b1);
    for (int k = 1; k < PHASES; k++) begin
      for (int offset = 0; offset < FRAME_XINGS; offset++) begin
        // A command is stamped in phase 2, so only crossings that reach it
        // carry one
        short_crossing(k, (k > 2) ? 11'h001 : 11'h000);
        idle(offset + 1);
      end
      read_frame_num();
    end
    for (int m = 0; m < 4; m++) begin
      for (int c = 0; c < PHASES * (m + 1); c++) drive_cycle(1'b0, 1'b0, 16'h0);
      idle(m + 2);
    end
    // Extra strobe between two regular ones
    for (int k = 1; k < PHASES; k++) begin
      short_crossing(k);
      idle(3);
    end
    // Crossings of one cycle
    for (int c = 0; c < 300; c++) drive_cycle(1'b1, 1'b0, 16'h0);
    idle(STREAM_LAG + 2);
    // The crossing before a commit boundary cut short after its BCR
    for (int k = 3; k < PHASES; k++) begin
      cfg_t value = cfg;
      value.stream_en = !cfg.stream_en;
      set_cfg(value, 1'b1);
      short_crossing(k, CMD_BCR);
      idle(2);
      if (cfg_request) fail("testbench: STREAM_EN did not switch at the boundary");
      idle($urandom_range(20, 5));
    end
    // Random strobes under traffic, streaming on
    stream_at_bcr(1'b1);
    check_cmds = 1'b0;
    for (int c = 0; c < 20000; c++) begin
      logic [10:0] data = random_cmds(40) & ~CMD_BCR;
      drive_cycle($urandom_range(4) == 0, 1'b1, wire_code(data));
      if (c % 1000 == 0) read_frame_num();
    end
    idle(STREAM_LAG + 4);
    check_cmds = 1'b1;
    read_all_status();
    drain_reads();
  endtask

  // Reset with frames open and requests waiting, sometimes with streaming
  // already on in the first crossing
  task automatic test_stream_reset();
    start_run();
    for (int r = 0; r < 24; r++) begin
      int lead_cycles = $urandom_range(9);
      if (!cfg.stream_en) stream_at_bcr(1'b1);
      for (int n = $urandom_range(40, 8); n > 0; n--) send(random_cmds(30) & ~CMD_BCR);
      read_frame_num();
      for (int c = 0; c < lead_cycles; c++) drive_cycle(c == 0, 1'b1, wire_code(11'h001));
      apply_reset($urandom_range(3, 1));
      while (reset_hold > 0) drive_cycle(1'b0, 1'b0, 16'h0);
      if (r % 2 == 1) cfg.stream_en <= 1'b1;
      idle($urandom_range(30, 14));
      read_frame_num();
      drain_reads();
    end
    idle(STREAM_LAG + 4);
    read_all_status();
    drain_reads();
  endtask

  // ---------------------------------------------------------------------------
  // Failover scenarios
  // ---------------------------------------------------------------------------
  localparam int K_CLEAN = 0;
  localparam int K_CORR = 1;
  localparam int K_DBE = 2;
  localparam int K_MISS = 3;
  localparam int K_STUCK0 = 4;
  localparam int K_STUCK1 = 5;

  // Command frames that release nothing: a nibble without WR_VALID, never the
  // same twice in a row
  int marker_count = 0;

  function automatic logic [10:0] marker();
    marker_count++;
    return {4'(marker_count % 15 + 1), 7'h00};
  endfunction

  // Frame of one input in the given class
  function automatic logic [15:0] class_frame(input logic [10:0] data, input int kind);
    int first_bit = $urandom_range(15);
    int second_bit = (first_bit + 1 + $urandom_range(14)) % 16;
    case (kind)
      K_CLEAN:  return wire_code(data);
      K_CORR:   return wire_code(data) ^ 16'(1 << first_bit);
      K_DBE:    return wire_code(data) ^ 16'((1 << first_bit) | (1 << second_bit));
      K_STUCK0: return 16'h0000;
      K_STUCK1: return 16'hFFFF;
      default:  return 16'($urandom);
    endcase
  endfunction

  // Any class but clean
  function automatic int bad_kind();
    case ($urandom_range(4))
      0:       return K_CORR;
      1:       return K_DBE;
      2:       return K_MISS;
      3:       return K_STUCK0;
      default: return K_STUCK1;
    endcase
  endfunction

  // Any class but clean or corrected
  function automatic int dead_kind();
    case ($urandom_range(3))
      0:       return K_DBE;
      1:       return K_MISS;
      2:       return K_STUCK0;
      default: return K_STUCK1;
    endcase
  endfunction

  task automatic send2(input logic [10:0] data_a, input int kind_a, input logic [10:0] data_b,
                       input int kind_b);
    crossing2(kind_a != K_MISS, class_frame(data_a, kind_a), kind_b != K_MISS,
              class_frame(data_b, kind_b));
  endtask

  task automatic send_both(input logic [10:0] data);
    send2(data, K_CLEAN, data, K_CLEAN);
  endtask

  // The settings change in the step of the next crossing sent, as at a
  // commit boundary
  task automatic set_failover(input bit enable, input bit primary, input int limit);
    cfg_t value = cfg_request ? cfg_next : cfg;
    value.failover_en = enable;
    value.primary     = primary;
    value.limit       = 8'(limit);
    set_cfg(value);
  endtask

  task automatic expect_model(input bit condition, input string what);
    checks++;
    if (!condition) fail($sformatf("scenario: %s", what));
  endtask

  // Two aligned clean crossings, the second a fresh command frame: an
  // agreement
  task automatic gain_trust();
    send_both(11'h000);
    send_both(marker());
  endtask

  // Both inputs up, A active, standby untrusted, with the given limit
  task automatic fresh_state(input int limit);
    set_failover(1'b0, 1'b1, limit);
    repeat (limit + 1) send_both(11'h000);
    set_failover(1'b0, 1'b0, limit);
    send_both(11'h000);
    send2(marker(), K_CLEAN, marker(), K_CLEAN);
    set_failover(1'b1, 1'b0, limit);
    send_both(11'h000);
    expect_model(f_active == 0 && f_up[0] && f_up[1] && !f_trusted, "fresh state reached");
  endtask

  task automatic start_run2();
    apply_reset(3, 1'b0);
    for (int k = 0; k < 4; k++) drive_cycle(1'b0, 1'b0, 16'h0);
    // Frames of both inputs before the first strobe are neither used nor
    // counted
    for (int k = 0; k < 7; k++)
    drive_cycle(1'b0, 1'b1, class_frame(11'h01F, K_DBE), 1'b1, class_frame(11'h01F, K_CORR));
    watch_status = 1'b1;
  endtask

  // Every pair of frame classes under each active input, trust and standby
  // health, against the order of 4.8.2
  task automatic test_fo_choice();
    start_run2();
    for (int active = 0; active < 2; active++)
    for (int trusted = 0; trusted < 2; trusted++)
    for (int standby_up = 0; standby_up < 2; standby_up++)
    for (int kind_a = 0; kind_a < 4; kind_a++)
    for (int kind_b = 0; kind_b < 4; kind_b++) begin
      int kinds  [2];
      int standby = 1 - active;
      bit expect_used = 1'b0;
      int expect_input = active;
      bit expect_corrected = 1'b0;
      bit standby_ok = trusted && standby_up;
      kinds = '{kind_a, kind_b};

      // Both up, then the active input by a commit, with FAILOVER_EN 0
      set_failover(1'b0, 1 - active, 2);
      repeat (3) send_both(11'h000);
      set_failover(1'b0, active, 2);
      send_both(11'h000);
      gain_trust();
      if (!trusted) send2(marker(), K_CLEAN, marker(), K_CLEAN);
      if (!standby_up) begin
        repeat (2) begin
          if (active == 0) send2(11'h000, K_CLEAN, 11'h000, dead_kind());
          else send2(11'h000, dead_kind(), 11'h000, K_CLEAN);
        end
      end
      expect_model(f_active == active && f_trusted == trusted && f_up[standby] == standby_up,
                   "state before the choice");

      if (kinds[active] == K_CLEAN) begin
        expect_used = 1'b1;
      end else if (kinds[standby] == K_CLEAN && standby_ok) begin
        expect_used  = 1'b1;
        expect_input = standby;
      end else if (kinds[active] == K_CORR) begin
        expect_used      = 1'b1;
        expect_corrected = 1'b1;
      end else if (kinds[standby] == K_CORR && standby_ok) begin
        expect_used      = 1'b1;
        expect_input     = standby;
        expect_corrected = 1'b1;
      end

      // L1A from A, TP from B, so the releases show the input used
      send2(11'h001, kind_a, 11'h008, kind_b);
      expect_model(f_last_used == expect_used && (!expect_used || (f_last_input == expect_input &&
                   f_last_corrected == expect_corrected)), $sformatf(
                   "choice active %0d trusted %0d up %0d kinds %0d %0d", active, trusted,
                   standby_up, kind_a, kind_b));
      if (kind_a == K_DBE || kind_b == K_DBE) read_queue.push_back(16'h0202);
      read_queue.push_back(16'h0258);
    end
    read_all_status();
    drain_reads();
    idle(20);
  endtask

  // Up and down by the runs of 4.8.5 under several limits
  task automatic test_fo_health();
    int limits[$] = '{1, 2, 3, 7, 16, 255};
    start_run2();
    foreach (limits[n]) begin
      int limit = limits[n];
      set_failover(1'b0, 1'b0, limit);
      repeat (limit) send_both(11'h000);
      expect_model(f_up[0] && f_up[1] && f_active == 0, "clean runs bring both inputs up");

      // Bad runs one short of the limit on the standby
      repeat (3) begin
        repeat (limit - 1) send2(11'h000, K_CLEAN, 11'h000, bad_kind());
        expect_model(f_up[1], "a bad run one short of the limit keeps the input up");
        send_both(11'h000);
      end

      // A bad run of the limit takes it down, clean runs one short keep it so
      repeat (limit) send2(11'h000, K_CLEAN, 11'h000, bad_kind());
      expect_model(!f_up[1], "a bad run of the limit takes the input down");
      repeat (2) begin
        repeat (limit - 1) send_both(11'h000);
        if (limit > 1) expect_model(!f_up[1], "a clean run one short keeps the input down");
        send2(11'h000, K_CLEAN, 11'h000, bad_kind());
      end
      repeat (limit) send_both(11'h000);
      expect_model(f_up[1], "a clean run of the limit brings the input up");

      // The active input goes down alike, and stays active with FAILOVER_EN 0
      repeat (limit) send2(11'h000, bad_kind(), 11'h000, K_CLEAN);
      expect_model(!f_up[0] && f_active == 0, "active input down, not switched");
      repeat (limit) send_both(11'h000);
      expect_model(f_up[0], "active input up again");

      // Runs saturate at 255
      if (limit == 255) begin
        repeat (300) send2(11'h000, K_CLEAN, 11'h000, bad_kind());
        repeat (254) send_both(11'h000);
        expect_model(!f_up[1], "saturated bad run, clean run one short");
        send_both(11'h000);
        expect_model(f_up[1], "clean run of 255");
        repeat (300) send_both(11'h000);
        repeat (254) send2(11'h000, K_CLEAN, 11'h000, bad_kind());
        expect_model(f_up[1], "saturated clean run, bad run one short");
        send2(11'h000, K_CLEAN, 11'h000, bad_kind());
        expect_model(!f_up[1], "bad run of 255");
        repeat (255) send_both(11'h000);
      end
      read_all_status();
    end

    // A smaller limit acts in the first step after its commit
    set_failover(1'b0, 1'b0, 16);
    repeat (16) send_both(11'h000);
    repeat (10) send2(11'h000, K_CLEAN, 11'h000, bad_kind());
    expect_model(f_up[1], "ten bad frames under a limit of 16");
    set_failover(1'b0, 1'b0, 5);
    send2(11'h000, K_CLEAN, 11'h000, bad_kind());
    expect_model(!f_up[1], "eleventh bad frame under the new limit of 5");

    // Runs restart at a change of the active input: A's bad run of 3 is
    // dropped by the commit to B, so A needs 4 more bad frames
    set_failover(1'b0, 1'b0, 4);
    repeat (4) send_both(11'h000);
    repeat (2) send2(11'h000, bad_kind(), 11'h000, K_CLEAN);
    set_failover(1'b0, 1'b1, 4);
    send2(11'h000, bad_kind(), 11'h000, K_CLEAN);
    expect_model(f_active == 1 && f_up[0], "commit to B with A's bad run at 3");
    repeat (3) send2(11'h000, bad_kind(), 11'h000, K_CLEAN);
    expect_model(f_up[0], "A up after three more bad frames");
    send2(11'h000, bad_kind(), 11'h000, K_CLEAN);
    expect_model(!f_up[0], "A down after four bad frames");
    read_all_status();
    drain_reads();
    idle(20);
  endtask

  // Agreement, mismatch, trust and OFFSET of 4.8.4
  task automatic test_fo_trust();
    logic [10:0] stream[$];
    logic [10:0] data;
    start_run2();
    set_failover(1'b0, 1'b0, 4);
    repeat (4) send_both(11'h000);
    expect_model(!f_trusted && !f_offset, "untrusted after reset");

    // No agreement: idle frames, after a missing frame, on corrected frames,
    // on a repeated frame
    repeat (3) send_both(11'h000);
    send2(11'h000, K_MISS, 11'h000, K_CLEAN);
    send_both(marker());
    expect_model(!f_trusted, "no agreement after a missing frame");
    send_both(11'h000);
    data = marker();
    send2(data, K_CORR, data, K_CLEAN);
    expect_model(!f_trusted, "no agreement on a corrected frame");
    data = marker();
    send2(data, K_CLEAN, data, K_MISS);
    send_both(data);
    expect_model(!f_trusted, "no agreement after a missing standby frame");
    send_both(data);
    expect_model(!f_trusted, "no agreement on a repeated frame");

    // Agreement, then a mismatch on a corrected frame
    send_both(marker());
    expect_model(f_trusted && !f_offset, "agreement");
    send2(marker(), K_CLEAN, marker(), K_CORR);
    expect_model(!f_trusted && !f_offset, "mismatch without an offset");
    gain_trust();
    expect_model(f_trusted, "trust regained");

    // B one crossing late, then one crossing early, over a stream that
    // repeats one frame: the repeat never agrees
    for (int late = 1; late >= -1; late -= 2) begin
      stream.delete();
      for (int g = 0; g < 44; g++) stream.push_back(marker() | random_cmds(30));
      stream[41] = stream[40];
      for (int g = 1; g < 43; g++) send2(stream[g], K_CLEAN, stream[g-late], K_CLEAN);
      expect_model(f_offset && !f_trusted, "OFFSET set by a slipped input");
      // A mismatch without the offset condition leaves OFFSET
      send2(marker(), K_CLEAN, marker(), K_CLEAN);
      expect_model(f_offset, "OFFSET kept by a plain mismatch");
      // Realigned, the first fresh command frame agrees
      send_both(11'h000);
      send_both(marker());
      expect_model(f_trusted && !f_offset, "agreement clears OFFSET");
    end

    // Random classes on aligned and slipped streams
    for (int n = 0; n < 3000; n++) begin
      int late = (n / 300) % 3 - 1;
      stream.push_back(($urandom_range(4) == 0) ? stream[$] : random_cmds(40) | marker());
      send2(stream[stream.size()-2], ($urandom_range(9) == 0) ? bad_kind() : K_CLEAN,
            stream[stream.size()-2-late], ($urandom_range(9) == 0) ? bad_kind() : K_CLEAN);
      if (stream.size() > 8) void'(stream.pop_front());
    end
    read_all_status();
    drain_reads();
    idle(20);
  endtask

  // Switches of 4.8.6 rule 2 and substitutions around them
  task automatic test_fo_switch();
    int limits[$] = '{1, 3, 16};
    int switches;
    int substs;
    int kind;
    start_run2();
    foreach (limits[n]) begin
      int limit = limits[n];
      fresh_state(limit);
      gain_trust();

      // A fails: B is used at once and becomes active at the limit
      kind = dead_kind();
      switches = n_switch;
      substs = n_subst;
      repeat (limit - 1) send2(11'h000, kind, marker() | random_cmds(30), K_CLEAN);
      expect_model(f_active == 0 && n_switch == switches, "no switch before the limit");
      send2(11'h000, kind, marker() | random_cmds(30), K_CLEAN);
      expect_model(f_active == 1 && n_switch == switches + 1, "switch at the limit");
      expect_model(n_subst == substs + limit, "B substituted until the switch");

      // A comes back and stays standby; then B fails and A takes over
      repeat (limit + 2) send_both(marker() | random_cmds(30));
      expect_model(f_active == 1 && f_up[0], "no switch back while B is up");
      kind = dead_kind();
      repeat (limit) send2(marker() | random_cmds(30), K_CLEAN, 11'h000, kind);
      expect_model(f_active == 0 && n_switch == switches + 2, "switch back to A");

      // With FAILOVER_EN 0 a down active input stays active
      set_failover(1'b0, 1'b0, limit);
      repeat (limit + 3) send2(11'h000, kind, marker() | random_cmds(30), K_CLEAN);
      expect_model(f_active == 0 && !f_up[0], "no switch with FAILOVER_EN 0");
      // Setting FAILOVER_EN is no commit, so the switch follows in its step
      set_failover(1'b1, 1'b0, limit);
      send2(11'h000, kind, marker(), K_CLEAN);
      expect_model(f_active == 1, "switch in the step that sets FAILOVER_EN");

      // Both inputs down: no used frame
      repeat (limit + 2) send2(11'h000, dead_kind(), 11'h000, dead_kind());
      expect_model(!f_last_used, "no used frame with both inputs dead");
      read_all_status();
    end

    // A write continues across substitutions and a switch, and breaks at a
    // crossing without a used frame
    for (int w = 0; w < 12; w++) begin
      logic [31:0] word = {16'($urandom), 16'($urandom)};
      int break_at = (w % 3 == 2) ? $urandom_range(7) : 8;
      fresh_state(3);
      gain_trust();
      for (int f = 0; f < 8; f++) begin
        logic [10:0] frame_data_word = random_cmds(20);
        frame_data_word[`CTC_FC_WR_VALID] = 1'b1;
        frame_data_word[`CTC_FC_WR_FIRST] = (f == 0);
        frame_data_word[10:7] = word[31-4*f-:4];
        if (f == break_at)
          send2(frame_data_word, dead_kind(), frame_data_word, dead_kind());
        else if (f >= 2 && f < 5 + w % 3)
          send2(frame_data_word, dead_kind(), frame_data_word, K_CLEAN);
        else send_both(frame_data_word);
      end
      idle(1);
    end
    read_all_status();
    drain_reads();
    idle(20);
  endtask

  // No switch onto a standby seen one crossing apart: B late or early while
  // A dies on corrected frames, then the agreement that clears OFFSET
  task automatic test_fo_offset();
    logic [10:0] stream[$];
    int          limits[$] = '{1, 3, 8};
    int          switches;
    start_run2();
    foreach (limits[n]) begin
      for (int late = 1; late >= -1; late -= 2) begin
        int limit = limits[n];
        fresh_state(limit);
        gain_trust();
        switches = n_switch;

        // The agreed frame is taken as the slipped input's previous frame, so
        // the first crossing already shows OFFSET: a late B repeats it, and
        // an early B had sent the frame A repeats now
        stream.delete();
        stream.push_back(f_prev[0]);
        for (int g = 0; g < limit + 8; g++) stream.push_back(marker() | random_cmds(40));
        if (late == -1) stream[1] = stream[0];
        for (int g = 1; g < limit + 8; g++) send2(stream[g], K_CORR, stream[g-late], K_CLEAN);
        expect_model(f_offset && !f_up[0] && f_up[1] && f_active == 0 && n_switch == switches,
                     "no switch while OFFSET is set");

        // An aligned fresh command frame agrees and clears OFFSET; A is still
        // down, so the switch follows in that step
        send_both(11'h000);
        send_both(marker() | random_cmds(40));
        if (limit > 2) begin
          expect_model(!f_offset && f_active == 1 && n_switch == switches + 1,
                       "switch in the step whose agreement clears OFFSET");
        end
        read_all_status();
      end
    end
    expect_model(n_offset_blocks >= 6, "switches blocked by OFFSET");
    drain_reads();
    idle(20);
  endtask

  // Commits of 4.8.6 rule 1, against switches in one step
  task automatic test_fo_commit();
    int switches;
    start_run2();
    fresh_state(4);

    // Commit to B while B is up
    switches = n_switch;
    set_failover(1'b1, 1'b1, 4);
    send_both(11'h000);
    expect_model(f_active == 1 && n_switch == switches + 1, "commit moves to B");
    // Writing the old value, setting FAILOVER_EN or leaving them alone
    set_failover(1'b1, 1'b1, 4);
    send_both(11'h000);
    set_failover(1'b0, 1'b1, 4);
    send_both(11'h000);
    set_failover(1'b1, 1'b1, 4);
    send_both(11'h000);
    set_failover(1'b1, 1'b1, 9);
    send_both(11'h000);
    expect_model(f_active == 1 && n_switch == switches + 1, "commits that move nothing");

    // Commit onto a down input is not moved
    set_failover(1'b0, 1'b1, 4);
    repeat (4) send2(11'h000, dead_kind(), 11'h000, K_CLEAN);
    set_failover(1'b0, 1'b0, 4);
    send2(11'h000, dead_kind(), 11'h000, K_CLEAN);
    expect_model(f_active == 1 && n_switch == switches + 1, "commit onto a down input");
    repeat (6) send_both(11'h000);
    expect_model(f_active == 1 && f_up[0], "a later rise of the primary moves nothing");

    // Clearing FAILOVER_EN moves to FCMD_PRIMARY when it is up
    set_failover(1'b1, 1'b0, 4);
    send_both(11'h000);
    set_failover(1'b0, 1'b0, 4);
    send_both(11'h000);
    expect_model(f_active == 0 && n_switch == switches + 2, "clearing FAILOVER_EN moves to A");

    // Commit and switch in one step: A is active with B as primary, A goes
    // down with B up, and the commit makes A primary again. A stays, and the
    // switch follows in the next step.
    fresh_state(4);
    repeat (4) send2(11'h000, K_CLEAN, 11'h000, dead_kind());
    set_failover(1'b1, 1'b1, 4);
    send2(11'h000, K_CLEAN, 11'h000, dead_kind());
    expect_model(f_active == 0 && !f_up[1], "commit onto a down B");
    repeat (4) send_both(11'h000);
    switches = n_switch;
    repeat (3) send2(11'h000, dead_kind(), 11'h000, K_CLEAN);
    set_failover(1'b1, 1'b0, 4);
    send2(11'h000, dead_kind(), 11'h000, K_CLEAN);
    expect_model(f_active == 0 && !f_up[0] && f_up[1] && n_switch == switches,
                 "commit wins over the switch");
    expect_model(n_commit_blocks_switch > 0, "commit met a switch");
    send2(11'h000, dead_kind(), 11'h000, K_CLEAN);
    expect_model(f_active == 1 && n_switch == switches + 1, "switch in the next step");

    // A commit clearing FAILOVER_EN where A goes down keeps A
    fresh_state(4);
    switches = n_switch;
    repeat (3) send2(11'h000, dead_kind(), 11'h000, K_CLEAN);
    set_failover(1'b0, 1'b0, 4);
    send2(11'h000, dead_kind(), 11'h000, K_CLEAN);
    expect_model(f_active == 0 && !f_up[0] && n_switch == switches, "cleared FAILOVER_EN keeps A");

    // The same step with a commit to B moves once
    fresh_state(4);
    switches = n_switch;
    repeat (3) send2(11'h000, dead_kind(), 11'h000, K_CLEAN);
    set_failover(1'b1, 1'b1, 4);
    send2(11'h000, dead_kind(), 11'h000, K_CLEAN);
    expect_model(f_active == 1 && n_switch == switches + 1, "commit to B where A goes down");

    // Commit to A where B goes down and A is up
    repeat (6) send_both(11'h000);
    repeat (3) send2(11'h000, K_CLEAN, 11'h000, dead_kind());
    set_failover(1'b1, 1'b0, 4);
    send2(11'h000, K_CLEAN, 11'h000, dead_kind());
    expect_model(f_active == 0 && n_switch == switches + 2, "commit to A where B goes down");

    // Commit to B where B goes down in the same step: not moved, and no
    // switch either as A is up
    repeat (6) send_both(11'h000);
    repeat (3) send2(11'h000, K_CLEAN, 11'h000, dead_kind());
    set_failover(1'b1, 1'b1, 4);
    send2(11'h000, K_CLEAN, 11'h000, dead_kind());
    expect_model(f_active == 0 && n_switch == switches + 2, "commit onto an input going down");

    // Random commits under random classes
    for (int n = 0; n < 4000; n++) begin
      if ($urandom_range(5) == 0)
        set_failover($urandom_range(2) != 0, $urandom_range(1), $urandom_range(6, 1));
      send2(11'h000, ($urandom_range(2) == 0) ? bad_kind() : K_CLEAN, 11'h000,
            ($urandom_range(2) == 0) ? bad_kind() : K_CLEAN);
      if (n % 500 == 0) read_all_status();
    end
    read_all_status();
    drain_reads();
    idle(20);
  endtask

  // Per-input counts, MISMATCH_CNT, SUBST_CNT and SWITCH_CNT with clears in
  // the step cycle and elsewhere
  task automatic test_fo_counters();
    start_run2();
    fresh_state(3);
    for (int n = 0; n < 6000; n++) begin
      logic [10:0] data = random_cmds(30) | marker();
      int kind_a = ($urandom_range(3) == 0) ? bad_kind() : K_CLEAN;
      int kind_b = ($urandom_range(3) == 0) ? bad_kind() : K_CLEAN;
      if (n % 50 == 0) gain_trust();
      if (n % 97 == 0) begin
        clear_phase   = ($urandom_range(1) == 0) ? 2 : $urandom_range(9);
        clear_request = 1'b1;
      end
      if (n % 211 == 0) set_failover($urandom_range(3) != 0, $urandom_range(1), $urandom_range(5, 1));
      if (n % 37 == 0) read_all_status();
      send2(data, kind_a, ($urandom_range(19) == 0) ? marker() : data, kind_b);
    end
    clear_phase = 9;
    read_all_status();
    drain_reads();
    idle(20);
  endtask

  // Every failover counter held at its maximum
  task automatic test_fo_saturate();
    start_run2();
    watch_status = 1'b0;
    // Limit 1: A corrected against a clean B, then A clean against a double
    // on B, so the active input changes in every crossing
    set_failover(1'b1, 1'b0, 1);
    for (int n = 0; n < 66000; n++) begin
      send2(11'h080, K_CORR, 11'h100, K_CLEAN);
      send2(11'h000, K_CLEAN, 11'h000, K_DBE);
      if (n % 8000 == 0) read_all_status();
    end
    read_all_status();
    drain_reads();
    // Trusted and up B substitutes for a missing A, FAILOVER_EN 0
    set_failover(1'b0, 1'b0, 255);
    repeat (300) send_both(11'h000);
    gain_trust();
    for (int n = 0; n < 66000; n++) begin
      send2(11'h000, K_MISS, 11'h000, K_CLEAN);
      send2(11'h000, K_MISS, 11'h000, K_CORR);
      if (n % 8000 == 0) read_all_status();
    end
    read_all_status();
    drain_reads();
    // Double errors on A with B missing
    for (int n = 0; n < 66000; n++) begin
      send2(11'h000, K_DBE, 11'h000, K_MISS);
      if (n % 8000 == 0) read_all_status();
    end
    read_all_status();
    drain_reads();
    expect_model(m_cnt_miss[0] == CNT_MAX && m_cnt_miss[1] == CNT_MAX &&
                 m_cnt_in_sbe[0] == CNT_MAX && m_cnt_in_sbe[1] == CNT_MAX &&
                 m_cnt_in_dbe[0] == CNT_MAX && m_cnt_in_dbe[1] == CNT_MAX &&
                 m_cnt_switch == CNT_MAX && m_cnt_subst == CNT_MAX &&
                 m_cnt_mismatch == CNT_MAX && m_cnt_sbe == CNT_MAX && m_cnt_dbe == CNT_MAX,
                 "every failover counter at its maximum");
    clear_request = 1'b1;
    idle(2);
    read_all_status();
    drain_reads();
  endtask

  // Reset from every kind of failover state
  task automatic test_fo_reset();
    int from_b = 0;
    start_run2();
    for (int r = 0; r < 30; r++) begin
      int lead_cycles = $urandom_range(9);
      fresh_state($urandom_range(4, 1));
      if (r % 2 == 0) gain_trust();
      for (int n = $urandom_range(40, 5); n > 0; n--) begin
        if ($urandom_range(7) == 0) set_failover(1'($urandom), 1'($urandom), $urandom_range(4, 1));
        send2(marker() | random_cmds(30), ($urandom_range(2) == 0) ? bad_kind() : K_CLEAN,
              marker(), ($urandom_range(4) == 0) ? bad_kind() : K_CLEAN);
      end
      if (f_active == 1) from_b++;
      for (int c = 0; c < lead_cycles; c++)
      drive_cycle(c == 0, 1'b1, class_frame(11'h001, K_CORR), 1'b1, class_frame(11'h001, K_DBE));
      apply_reset($urandom_range(3, 1));
      while (reset_hold > 0)
      drive_cycle(1'b0, 1'b1, class_frame(11'h001, K_DBE), 1'b1, class_frame(11'h001, K_CORR));
      // Idle crossings after the reset move nothing of the state
      read_all_status();
      drain_reads();
      expect_model(f_active == 0 && !f_trusted && !f_offset && m_cnt_switch == 0 &&
                   m_cnt_subst == 0 && m_cnt_mismatch == 0, "reset state");
    end
    expect_model(from_b >= 3, "resets with B active");
    idle(20);
  endtask

  // Everything at once: classes, slips, commits, writes, clears and a reset
  task automatic test_fo_random();
    logic [10:0] stream[$];
    logic [10:0] write_frames[$];
    int          late = 0;
    start_run2();
    stream.push_back(11'h000);
    stream.push_back(11'h000);
    stream.push_back(11'h000);
    for (int n = 0; n < 8000; n++) begin
      int          kind_a;
      int          kind_b;
      logic [10:0] data;
      if (n % 400 == 0) late = $urandom_range(2) - 1;
      if (n % 89 == 0)
        set_failover($urandom_range(3) != 0, $urandom_range(1),
                     ($urandom_range(9) == 0) ? $urandom_range(255, 1) : $urandom_range(8, 1));
      if (n % 61 == 0) read_all_status();
      if (n % 701 == 0) begin
        clear_phase   = ($urandom_range(1) == 0) ? 2 : 9;
        clear_request = 1'b1;
      end
      if (n % 300 == 0) watch_status = $urandom_range(1);
      data = ($urandom_range(5) == 0) ? stream[$] : random_cmds(35);
      // Whole addressed writes now and then
      if (write_frames.size() == 0 && $urandom_range(29) == 0) begin
        logic [31:0] word = {16'($urandom), 16'($urandom)};
        for (int f = 0; f < 8; f++) begin
          logic [10:0] frame_word = random_cmds(20);
          frame_word[`CTC_FC_WR_VALID] = 1'b1;
          frame_word[`CTC_FC_WR_FIRST] = (f == 0);
          frame_word[10:7] = word[31-4*f-:4];
          write_frames.push_back(frame_word);
        end
      end
      if (write_frames.size() != 0) begin
        data = write_frames.pop_front();
      end else if ($urandom_range(15) == 0) begin
        data[`CTC_FC_WR_VALID] = 1'b1;
        data[`CTC_FC_WR_FIRST] = ($urandom_range(3) == 0);
        data[10:7] = 4'($urandom);
      end
      stream.push_back(data);
      kind_a = ($urandom_range(3) == 0) ? bad_kind() : K_CLEAN;
      kind_b = ($urandom_range(3) == 0) ? bad_kind() : K_CLEAN;
      // Long dead spells on one input
      if ((n / 150) % 5 == 1) kind_a = dead_kind();
      if ((n / 150) % 7 == 3) kind_b = dead_kind();
      send2(stream[stream.size()-2], kind_a, stream[stream.size()-2-late], kind_b);
      if (stream.size() > 8) void'(stream.pop_front());
      if (n == 4000) begin
        apply_reset(2);
        while (reset_hold > 0) drive_cycle(1'b0, 1'b1, 16'($urandom), 1'b1, 16'($urandom));
      end
    end
    clear_phase = 9;
    idle(20);
    read_all_status();
    drain_reads();
  endtask

  // ---------------------------------------------------------------------------
  // Regional readout scenarios
  // ---------------------------------------------------------------------------
  // R3 frame: WR_FIRST without WR_VALID, the nibble as region mask
  function automatic logic [10:0] r3_word(input logic [3:0] mask, input int cmd_percent = 0);
    logic [10:0] data = random_cmds(cmd_percent);
    data[`CTC_FC_WR_FIRST] = 1'b1;
    data[`CTC_FC_WR_VALID] = 1'b0;
    data[10:7] = mask;
    return data;
  endfunction

  function automatic logic [3:0] random_mask();
    return 4'($urandom_range(15, 1));
  endfunction

  task automatic read_r3_status();
    read_queue.push_back(16'h020C);
    read_queue.push_back(16'h020D);
    read_queue.push_back(16'h020E);
    read_queue.push_back(16'h0200);
    read_queue.push_back(16'h0203);
  endtask

  // Eight write frames with R3 frames placed before the frames given by
  // the bits of where; position 0 lies before WR_FIRST, outside the sequence
  task automatic send_write_r3(input logic [15:0] addr, input logic [15:0] value,
                               input logic [7:0] where, input logic [3:0] mask,
                               input int cmd_percent = 0);
    logic [31:0] word = {addr, value};
    for (int n = 0; n < 8; n++) begin
      logic [10:0] data = random_cmds(cmd_percent);
      if (where[n]) send(r3_word(mask, cmd_percent));
      data[`CTC_FC_WR_VALID] = 1'b1;
      data[`CTC_FC_WR_FIRST] = (n == 0);
      data[10:7] = word[31-4*n-:4];
      send(data);
    end
  endtask

  // R3s alone at every spacing, with L1As and other commands in the same
  // frame, numbers read back and a clear that leaves the counter
  task automatic test_r3_basic();
    cfg_t value;
    start_run();
    idle(2);
    read_r3_status();
    for (int mask = 1; mask < 16; mask++) begin
      send(r3_word(4'(mask)));
      idle(mask % 3);
    end
    read_r3_status();
    for (int i = 0; i < 200; i++) begin
      if (i % 40 == 0) begin
        value = CFG_RESET;
        value.l1a_delay = 4'($urandom);
        value.r3_latency = 9'($urandom_range(480, 16));
        value.latency = 9'($urandom_range(480, 16));
        set_cfg(value);
      end
      case (i % 4)
        0: send(r3_word(random_mask()));
        1: send(r3_word(random_mask()) | 11'h001);
        2: send(r3_word(random_mask(), 60));
        default: begin
          send(11'h001);
          send(r3_word(random_mask()));
        end
      endcase
      if ($urandom_range(3) == 0) idle($urandom_range(3, 1));
      if (i % 25 == 0) read_r3_status();
    end
    // A clear leaves the counter and the FRAME_LOSS condition alone. Only
    // used frames surround it, so the next R3 sees the loss from before.
    send(r3_word(4'h0));
    read_r3_status();
    drain_reads();
    send(r3_word(random_mask()));
    idle(1);
    clear_request = 1'b1;
    while (clear_request) send(11'h000);
    send(11'h000);
    send(r3_word(random_mask()));
    read_r3_status();
    drain_reads();
    idle(1);
    send(r3_word(random_mask()));
    idle(20);
    read_all_status();
    drain_reads();
  endtask

  // R3s inside addressed writes at each frame position, alone and in runs,
  // with mask 0 inside and outside a sequence
  task automatic test_r3_writes();
    logic [10:0] data;
    start_run();
    idle(2);
    for (int rep = 0; rep < 3; rep++) begin
      for (int n = 0; n < 8; n++) begin
        send_write_r3(16'($urandom), 16'($urandom), 8'(1 << n), random_mask(), 30 * rep);
        read_queue.push_back(16'h0203);
      end
      send_write_r3(16'($urandom), 16'($urandom), 8'hFE, random_mask(), 30);
      send_write_r3(16'($urandom), 16'($urandom), 8'($urandom), random_mask(), 30);
      read_r3_status();
    end
    // Several R3s in a row between two write frames
    for (int n = 1; n < 8; n++) begin
      logic [31:0] word = {16'($urandom), 16'($urandom)};
      for (int k = 0; k < 8; k++) begin
        if (k == n) repeat ($urandom_range(4, 2)) send(r3_word(random_mask(), 20));
        data = 11'h0;
        data[`CTC_FC_WR_VALID] = 1'b1;
        data[`CTC_FC_WR_FIRST] = (k == 0);
        data[10:7] = word[31-4*k-:4];
        send(data);
      end
    end
    read_r3_status();
    drain_reads();
    // Mask 0 breaks a sequence at every position and counts no write error
    // outside one
    for (int n = 0; n < 8; n++) begin
      send_write_r3(16'($urandom), 16'($urandom), 8'(1 << n), 4'h0, 20);
      read_r3_status();
    end
    for (int i = 0; i < 10; i++) begin
      send(r3_word(4'h0, 40));
      idle($urandom_range(2));
    end
    // Mask 0 after an accepted R3 inside one sequence
    send_write_r3(16'($urandom), 16'($urandom), 8'h08, random_mask());
    for (int k = 0; k < 3; k++) begin
      data = 11'h0;
      data[`CTC_FC_WR_VALID] = 1'b1;
      data[`CTC_FC_WR_FIRST] = (k == 0);
      send(data);
      send(r3_word(k == 1 ? 4'h0 : random_mask()));
    end
    read_r3_status();
    drain_reads();
    clear_request = 1'b1;
    idle(2);
    read_all_status();
    drain_reads();
    idle(20);
  endtask

  // FRAME_LOSS from missing frames, double errors and dropped R3 frames,
  // and none from corrected frames or frames of the standby
  task automatic test_r3_floss();
    start_run();
    idle(1);
    // Crossings without a frame before the first R3 count from the start
    send(r3_word(random_mask()));
    send(r3_word(random_mask()));
    for (int i = 0; i < 120; i++) begin
      case (i % 8)
        0: idle(1);
        1: send(11'($urandom), 16'(3 << $urandom_range(14)));
        2: send(r3_word(random_mask()), 16'(3 << $urandom_range(14)));
        3: send(r3_word(random_mask()), 16'(1 << $urandom_range(15)));
        4: send(random_cmds(50));
        5: send(r3_word(4'h0));
        6: begin
          idle($urandom_range(2));
          send(random_cmds(30), 16'(1 << $urandom_range(15)));
        end
        default: ;
      endcase
      if ($urandom_range(1)) send(r3_word(random_mask(), 30));
      if (i % 10 == 0) read_r3_status();
      if (i % 50 == 49) clear_request = 1'b1;
    end
    // Input A silent with B carrying the frames: no crossing without a used
    // frame once B is UP and trusted, then both silent
    for (int i = 0; i < 40; i++) begin
      logic [10:0] data = (i % 3 == 0) ? r3_word(random_mask()) : (11'h001 << (i % 5));
      crossing2(i >= 20 ? 1'b0 : 1'b1, wire_code(data), 1'b1, wire_code(data));
    end
    for (int i = 0; i < 10; i++) crossing2(1'b0, 16'h0, 1'b0, 16'h0);
    for (int i = 0; i < 20; i++) begin
      logic [10:0] data = r3_word(random_mask());
      crossing2(1'b1, wire_code(data), 1'b1, wire_code(data));
    end
    idle(20);
    read_all_status();
    drain_reads();
  endtask

  // L1A_DELAY commits with R3s waiting, and R3_LATENCY changes that move
  // only the R3s decoded from the commit on
  task automatic test_r3_delays();
    int   levels[$] = '{0, 1, 2, 7, 8, 13, 14, 15};
    cfg_t value;
    start_run();
    idle(2);
    foreach (levels[i]) begin
      foreach (levels[j]) begin
        for (int spacing = 1; spacing <= 2; spacing++) begin
          value = CFG_RESET;
          value.l1a_delay = 4'(levels[i]);
          value.latency = 9'($urandom_range(480, 16));
          value.r3_latency = 9'($urandom_range(480, 16));
          set_cfg(value);
          for (int n = 0; n < 18; n++) begin
            if (n % spacing == 0) send(r3_word(random_mask(), 40));
            else idle(1);
          end
          value.l1a_delay = 4'(levels[j]);
          value.r3_latency = 9'($urandom_range(1) ? 16 : $urandom_range(480, 16));
          set_cfg(value);
          for (int n = 0; n < 18; n++) begin
            if (n % spacing == 0) send(r3_word(random_mask(), 40) | 11'h001);
            else idle(1);
          end
        end
      end
    end
    // R3_LATENCY alone under a steady R3 stream
    for (int i = 0; i < 40; i++) begin
      value = cfg;
      value.r3_latency = (i % 2) ? 9'd480 : 9'($urandom_range(480, 16));
      set_cfg(value);
      repeat (3) send(r3_word(random_mask()));
    end
    idle(20);
    read_all_status();
    drain_reads();
  endtask

  // Mask errors held at their maximum, and R3 numbers past 2^16
  task automatic test_r3_saturate();
    start_run();
    idle(2);
    for (int n = 0; n < 66000; n++) begin
      send(r3_word(4'h0, 20));
      send(r3_word(random_mask(), 20));
      if (n % 8000 == 0) read_r3_status();
    end
    read_r3_status();
    drain_reads();
    clear_request = 1'b1;
    idle(2);
    read_all_status();
    drain_reads();
  endtask

  // R3s with everything else, resets and commits included
  task automatic test_r3_random();
    start_run();
    for (int n = 0; n < 6000; n++) begin
      int choice = $urandom_range(99);
      if (n % 97 == 0) set_cfg(random_cfg(), $urandom_range(1));
      if (n % 53 == 0) read_all_status();
      if (n % 701 == 0) clear_request = 1'b1;
      if (choice < 8)
        send_write_r3(16'($urandom), 16'($urandom), 8'($urandom) & 8'($urandom),
                      $urandom_range(5) == 0 ? 4'h0 : random_mask(), 30);
      else if (choice < 16) idle($urandom_range(2, 1));
      else if (choice < 22)
        send(11'($urandom), 16'((1 << $urandom_range(15)) | (1 << $urandom_range(15))));
      else if (choice < 50)
        send(r3_word($urandom_range(7) == 0 ? 4'h0 : random_mask(), 35),
             ($urandom_range(9) == 0) ? 16'(1 << $urandom_range(15)) : 16'h0);
      else send(random_cmds(35), ($urandom_range(9) == 0) ? 16'(1 << $urandom_range(15)) : 16'h0);
      if (n == 3000) begin
        apply_reset(2);
        while (reset_hold > 0) drive_cycle(1'b0, 1'b1, wire_code(r3_word(random_mask())));
      end
    end
    idle(20);
    read_all_status();
    drain_reads();
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    void'($value$plusargs("max_cycles=%d", max_cycles));
    verbose = $test$plusargs("verbose");
    $display("TEST STARTED tb_timing %s", test_name);
    build_code_table();
    model_reset();
    for (int t = 0; t < TYPES; t++) n_releases[t] = 0;

    case (test_name)
      "frame_code":    test_frame_code();
      "writes":        test_writes();
      "bunch":         test_bunch();
      "bcr_cut":       test_bcr_cut();
      "evcnt":         test_evcnt();
      "delays":        test_delays();
      "strobe":        test_strobe();
      "reset":         test_reset();
      "regs":          test_regs();
      "saturate":      test_saturate();
      "random":        test_random();
      "stream_basic":  test_stream_basic();
      "stream_bcr":    test_stream_bcr();
      "stream_enable": test_stream_enable();
      "stream_strobe": test_stream_strobe();
      "stream_reset":  test_stream_reset();
      "fo_choice":     test_fo_choice();
      "fo_health":     test_fo_health();
      "fo_trust":      test_fo_trust();
      "fo_switch":     test_fo_switch();
      "fo_commit":     test_fo_commit();
      "fo_offset":     test_fo_offset();
      "fo_counters":   test_fo_counters();
      "fo_saturate":   test_fo_saturate();
      "fo_reset":      test_fo_reset();
      "fo_random":     test_fo_random();
      "r3_basic":      test_r3_basic();
      "r3_writes":     test_r3_writes();
      "r3_floss":      test_r3_floss();
      "r3_delays":     test_r3_delays();
      "r3_saturate":   test_r3_saturate();
      "r3_random":     test_r3_random();
      default:         $fatal(1, "tb_timing: unknown test %s", test_name);
    endcase

    // Every queued command must have left
    for (int t = 0; t < TYPES; t++)
    if (m_queue[t].size() != 0)
      fail($sformatf("type %0d left %0d commands queued", t, m_queue[t].size()));
    if (exp_wr_pending) fail("a write never came out");
    if (r3_queue.size() != 0) fail($sformatf("%0d R3s left queued", r3_queue.size()));
    // Streaming stops, and every frame closed by then must leave
    cfg.stream_en <= 1'b0;
    idle(FRAME_XINGS + STREAM_LAG + 2);
    if (s_open || s_frames.size() != 0)
      fail($sformatf("%0d stream requests never came out", s_frames.size()));

    $display("tb_timing %s: checks=%0d releases bcr=%0d ecr=%0d l1a=%0d tp=%0d cal=%0d", test_name,
             checks, n_releases[T_BCR], n_releases[T_ECR], n_releases[T_L1A], n_releases[T_TP],
             n_releases[T_CAL]);
    $display("tb_timing %s: writes=%0d reads=%0d foreign=%0d hist=%0d sbe=%0d dbe=%0d", test_name,
             n_writes, n_reads, n_reads_foreign, n_hist, n_sbe, n_dbe);
    $display("tb_timing %s: write_err=%0d orbit_err=%0d bcr_at_3563=%0d strobe_err=%0d", test_name,
             n_write_err, n_orbit_err, n_bcr_in_step, n_strobe_err);
    $display("tb_timing %s: resets=%0d max_queue=%0d", test_name, n_resets, max_queue);
    $display("tb_timing %s: strobe flags missing=%0d wrong phase=%0d", test_name,
             n_strobe_missing, n_strobe_wrong);
    $display("tb_timing %s: stream requests=%0d len1..4=%0d %0d %0d %0d high=%0d zero=%0d",
             test_name, n_str, n_str_len[1], n_str_len[2], n_str_len[3], n_str_len[4], n_str_high,
             n_str_zero);
    $display("tb_timing %s: stream starts=%0d stops=%0d", test_name, n_str_starts, n_str_stops);
    $display("tb_timing %s: failover steps=%0d switch=%0d subst=%0d mismatch=%0d agree=%0d",
             test_name, n_steps, n_switch, n_subst, n_mismatch, n_agree);
    $display("tb_timing %s: offset=%0d commits=%0d moved=%0d kept=%0d over switch=%0d", test_name,
             n_offset_set, n_commit, n_commit_move, n_commit_kept, n_commit_blocks_switch);
    $display("tb_timing %s: switches blocked by OFFSET=%0d", test_name, n_offset_blocks);
    $display("tb_timing %s: up rise=%0d fall=%0d none=%0d used A %0d/%0d B %0d/%0d", test_name,
             n_up_rise, n_up_fall, n_none, n_used_class[0][0], n_used_class[0][1],
             n_used_class[1][0], n_used_class[1][1]);
    $display("tb_timing %s: r3=%0d floss=%0d with_l1a=%0d mask_err=%0d paused=%0d broken=%0d",
             test_name, n_r3, n_r3_floss, n_r3_with_l1a, n_r3_mask_err, n_r3_paused, n_r3_break);
    $display("tb_timing %s: r3 pauses at write frame 1..7 %0d %0d %0d %0d %0d %0d %0d queue=%0d",
             test_name, n_r3_pause_position[1], n_r3_pause_position[2], n_r3_pause_position[3],
             n_r3_pause_position[4], n_r3_pause_position[5], n_r3_pause_position[6],
             n_r3_pause_position[7], n_r3_queue_max);
    if (errors == 0 && checks > 1000 && n_reads > 0 && enough()) begin
      $display("TEST PASSED tb_timing %s", test_name);
    end else begin
      $error("TEST FAILED tb_timing %s errors=%0d", test_name, errors);
    end
    $finish;
  end

  // Minimum activity per scenario, so that a quiet run cannot pass
  function automatic bit enough();
    case (test_name)
      "frame_code": return n_sbe >= 64 * 16 && n_dbe >= 64 * 120 && n_writes >= 16;
      "writes": return n_writes >= 25 && n_write_err >= 28;
      "bunch": return n_orbit_err >= 8 && n_bcr_in_step >= 2 && n_releases[T_BCR] >= 15;
      "bcr_cut": return n_orbit_err >= 22 && n_bcr_in_step >= 6 && n_releases[T_BCR] >= 29;
      "evcnt": return n_releases[T_ECR] >= 3 && n_releases[T_L1A] >= 100;
      "delays": return n_releases[T_L1A] >= 1500 && max_queue >= 15;
      "strobe": return n_strobe_err >= 65535 && n_strobe_missing >= 4 && n_strobe_wrong >= 4;
      "reset": return n_resets >= 25 && n_writes >= 20;
      "regs": return n_reads_foreign >= 9 && n_reads >= 30;
      "saturate":
      return n_sbe >= 65535 && n_dbe >= 65535 && n_write_err >= 65535 && n_orbit_err >= 65535;
      "stream_basic": return n_str >= 990 && n_str_len[4] >= 990 && n_reads >= 200;
      "stream_bcr":
      return n_str_len[1] >= 65000 && n_str_len[2] >= 20 && n_str_len[3] >= 20 &&
          n_str_high >= 400 && n_orbit_err >= 200;
      "stream_enable": return n_str_starts >= 8 && n_str_stops >= 8 && n_str >= 200;
      "stream_strobe":
      return n_strobe_err >= 4000 && n_str >= 1200 && n_strobe_missing >= 4 && n_strobe_wrong >= 4;
      "stream_reset": return n_resets >= 24 && n_str_zero >= 12 && n_str >= 120;
      "fo_choice": return n_subst >= 8 && n_used_class[1][1] >= 4 && n_none >= 20 && n_dbe >= 10;
      "fo_health": return n_up_fall >= 14 && n_up_rise >= 14;
      "fo_trust": return n_agree >= 10 && n_offset_set >= 2 && n_mismatch >= 100;
      "fo_switch": return n_switch >= 9 && n_subst >= 20 && n_writes >= 6 && n_write_err >= 4;
      "fo_commit":
      return n_commit_move >= 5 && n_commit_kept >= 2 && n_commit_blocks_switch >= 1 &&
          n_switch >= 30;
      "fo_offset": return n_offset_set >= 6 && n_offset_blocks >= 6;
      "fo_counters": return n_mismatch >= 100 && n_subst >= 100 && n_switch >= 20;
      "fo_saturate":
      return n_switch >= 131000 && n_mismatch >= 65535 && n_subst >= 131000 && n_dbe >= 65535;
      "fo_reset": return n_resets >= 30;
      "fo_random":
      return n_switch >= 20 && n_subst >= 200 && n_mismatch >= 150 && n_writes >= 5 &&
          n_offset_set >= 2 && n_resets >= 2;
      "r3_basic": return n_r3 >= 210 && n_r3_with_l1a >= 60 && n_r3_mask_err >= 1;
      "r3_writes":
      return n_writes >= 39 && n_r3_break >= 8 && n_r3_mask_err >= 18 &&
          n_r3_pause_position[1] >= 3 && n_r3_pause_position[2] >= 3 &&
          n_r3_pause_position[3] >= 3 && n_r3_pause_position[4] >= 3 &&
          n_r3_pause_position[5] >= 3 && n_r3_pause_position[6] >= 3 &&
          n_r3_pause_position[7] >= 3;
      "r3_floss": return n_r3 >= 100 && n_r3_floss >= 30 && n_r3 - n_r3_floss >= 30;
      "r3_delays": return n_r3 >= 1500 && n_r3_queue_max >= 15;
      "r3_saturate": return n_r3 >= 65536 && n_r3_mask_err >= 65535;
      "r3_random":
      return n_r3 >= 1000 && n_r3_paused >= 50 && n_r3_break >= 10 && n_r3_floss >= 50 &&
          n_resets >= 2 && n_writes >= 100;
      default: return n_releases[T_L1A] >= 1000 && n_writes >= 100 && n_resets >= 2;
    endcase
  endfunction

endmodule

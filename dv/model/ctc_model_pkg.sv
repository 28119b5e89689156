// ===========================================================================
// ctc_model_pkg.sv : transaction-level reference model of the block
// ===========================================================================
package ctc_model_pkg;

  // -------------------------------------------------------------------------
  // Constants
  // -------------------------------------------------------------------------
  localparam int PHASES       = 10;
  localparam int BINS         = 40;
  localparam int BCID_LAST    = 3563;
  localparam int L1ID_MOD     = 1 << 24;
  localparam int PQ_DEPTH     = 6;
  localparam int REC_SLOTS    = 32;
  localparam int CLOSE_XINGS  = 3;
  localparam int TRIG_LATENCY = 24;
  localparam int MAX_CAND     = 4;
  localparam int EVENT_SLOTS  = 16;
  localparam int TOT_MAX      = 63;
  localparam int MAX_CH       = 256;
  localparam int BCID_BINS    = 3564;
  localparam int SWAP_GUARD   = 16;
  localparam int FROZEN_XINGS = 512;
  localparam int HIST_MAX     = 65535;
  localparam int TRIPLE_MAX   = (1 << 24) - 1;
  localparam int I2C_DONE_CYCLES = 7;
  localparam int L1_DEPTH     = 512;
  localparam int L1_WRITTEN   = 5;
  localparam int MATCH_LAG    = 0;
  localparam int CUT_CYCLES   = 16;
  localparam int STREAM_LAG   = 13;
  localparam int FRAME_XINGS  = 4;
  localparam int WAIT_LIMIT   = 112;
  localparam int DESC_ENTRIES = 128;
  localparam int DESC_SINGLE  = 112;
  localparam int WINDOW_WAIT  = 6;
  localparam int L1_WRITE_AT  = 23;
  localparam int OFFER_DELAY  = 4;
  localparam int L1A_ARRIVAL  = 3;
  localparam int FRAME_ARRIVAL = 1;
  localparam int FIRST_READ   = 2;
  localparam int ADMIT_LIMIT  = 16;
  localparam int REFUSED_QUEUE = 16;
  localparam int RUN_QUEUE    = 32;
  localparam int FOLLOW_ON_MAX = 15;
  localparam int REFUSED_RUN_MAX = 65536;
  localparam int PACKER_TAKE  = 2;
  localparam int R3_QUEUE     = 16;
  localparam int R3_BUFFERS   = 16;
  localparam int COUNT_LAG    = 4;
  localparam int R3_QUIET     = 30000;
  localparam int VERSION      = 16'h0150;

  // Redundant fast-command inputs
  localparam bit [15:0] FRAME_XOR = 16'h5A35;
  localparam int RUN_MAX       = 255;
  localparam int FO_STEPS_KEPT = 65536;
  localparam int FO_REG_KEPT   = 8192;
  localparam int FO_QUIET      = 30000;

  // Drift tracking
  localparam int GAP_BCID_MIN = 3444;
  localparam int DRIFT_PROC   = 4;
  localparam int DRIFT_READY  = 40;
  localparam int COUNT_DELAY  = 40;
  localparam int GAP_HIT_SPAN = 25;
  localparam int SLOT_QUIET   = 20000;
  localparam int MOVE_COUNT_DELAY = 5;
  localparam int STROBE_PRE   = 21;
  localparam int NET_MAX      = 127;

  // Noise monitor
  localparam int NOISE_MARGIN     = 8;
  localparam int NOISE_DECIDE     = 1024;
  localparam int NOISE_MASK_AT    = 2;
  localparam int NOISE_LAST_MAX   = 3546;
  localparam int NOISE_PERIOD_MAX = 12;
  localparam int NOISE_LIMIT_MAX  = 256;
  localparam int NOISE_QUIET      = 30000;
  localparam int NOISE_END_LENGTH  = 0;
  localparam int NOISE_CUT_COMMIT  = 1;
  localparam int NOISE_CUT_WAITING = 2;

  // Noise monitor events for the cover points
  localparam int NOISE_COV_END_LENGTH          = 0;
  localparam int NOISE_COV_CUT_COMMIT          = 1;
  localparam int NOISE_COV_CUT_WAITING         = 2;
  localparam int NOISE_COV_BANK_TAKEN          = 3;
  localparam int NOISE_COV_BANK_SKIPPED        = 4;
  localparam int NOISE_COV_DECISION_ROOM       = 5;
  localparam int NOISE_COV_DECISION_LIMIT      = 6;
  localparam int NOISE_COV_CLEAR_AND_SET       = 7;
  localparam int NOISE_COV_RELEASE_AT_END      = 8;
  localparam int NOISE_COV_MASK_MID_PULSE      = 9;
  localparam int NOISE_COV_UNMASK_MID_PULSE    = 10;
  localparam int NOISE_COV_COMMIT_AT_LENGTH_END = 11;
  localparam int NOISE_COV_BINS                = 12;

  // Register changes of the noise monitor
  localparam int NOISE_F_CLEAR    = 0;
  localparam int NOISE_F_VALID    = 1;
  localparam int NOISE_F_BANK     = 2;
  localparam int NOISE_F_INTERVAL = 3;
  localparam int NOISE_F_WAITING  = 4;
  localparam int NOISE_F_SKIP     = 5;
  localparam int NOISE_F_CUT      = 6;
  localparam int NOISE_F_MASK     = 7;
  localparam int NOISE_F_FLAGS    = 8;
  localparam int NOISE_END_AT     = 7;
  localparam int NOISE_RELEASE_IGNORED = 6;
  localparam int NOISE_KEEP_CYCLES = 200000;

  // Fast-command data bits
  localparam int FC_L1A      = 0;
  localparam int FC_BCR      = 1;
  localparam int FC_ECR      = 2;
  localparam int FC_TP       = 3;
  localparam int FC_CAL      = 4;
  localparam int FC_WR_VALID = 5;
  localparam int FC_WR_FIRST = 6;

  // Class of one input's frame; the first three are decode outcomes
  localparam int FRAME_CLEAN   = 0;
  localparam int FRAME_CORR    = 1;
  localparam int FRAME_DOUBLE  = 2;
  localparam int FRAME_MISSING = 3;

  // Rule of the frame choice that gave the used frame
  localparam int CHOICE_NONE          = 0;
  localparam int CHOICE_CLEAN_ACTIVE  = 1;
  localparam int CHOICE_CLEAN_STANDBY = 2;
  localparam int CHOICE_CORR_ACTIVE   = 3;
  localparam int CHOICE_CORR_STANDBY  = 4;

  // Command types, in release order
  localparam int CMD_BCR = 0;
  localparam int CMD_ECR = 1;
  localparam int CMD_L1A = 2;
  localparam int CMD_TP  = 3;
  localparam int CMD_CAL = 4;
  localparam int CMD_TYPES = 5;

  // Register addresses
  localparam bit [15:0] A_CHIP_ID         = 16'h0000;
  localparam bit [15:0] A_VERSION         = 16'h0001;
  localparam bit [15:0] A_CMD             = 16'h0002;
  localparam bit [15:0] A_CFG_STATUS      = 16'h0003;
  localparam bit [15:0] A_SCRUB_CNT       = 16'h0004;
  localparam bit [15:0] A_RANGE_ERR_CNT   = 16'h0005;
  localparam bit [15:0] A_COMMIT_CNT      = 16'h0006;
  localparam bit [15:0] A_COMMIT_REF_CNT  = 16'h0007;
  localparam bit [15:0] A_PHASE           = 16'h0010;
  localparam bit [15:0] A_DEAD_TIME       = 16'h0011;
  localparam bit [15:0] A_L1A_DELAY       = 16'h0012;
  localparam bit [15:0] A_SKEW_A          = 16'h0013;
  localparam bit [15:0] A_SKEW_B          = 16'h0014;
  localparam bit [15:0] A_SKEW_SEL        = 16'h0015;
  localparam bit [15:0] A_L1_LATENCY      = 16'h0016;
  localparam bit [15:0] A_WINDOW          = 16'h0017;
  localparam bit [15:0] A_ECR_RESET_LO    = 16'h0018;
  localparam bit [15:0] A_ECR_RESET_HI    = 16'h0019;
  localparam bit [15:0] A_ROAD_WIDTH      = 16'h001A;
  localparam bit [15:0] A_BUSY_THRESHOLD  = 16'h001B;
  localparam bit [15:0] A_TP_BOARD_MASK   = 16'h001C;
  localparam bit [15:0] A_TP_WIDTH        = 16'h001D;
  localparam bit [15:0] A_CAL_COUNT       = 16'h001E;
  localparam bit [15:0] A_CAL_SPACING     = 16'h001F;
  localparam bit [15:0] A_HIST_BOARD      = 16'h0020;
  localparam bit [15:0] A_STREAM_EN       = 16'h0021;
  localparam bit [15:0] A_STREAM_SLOTS    = 16'h0022;
  localparam bit [15:0] A_DRIFT_EN        = 16'h0023;
  localparam bit [15:0] A_GAP_BCID        = 16'h0024;
  localparam bit [15:0] A_DRIFT_PERIOD    = 16'h0025;
  localparam bit [15:0] A_DRIFT_XING      = 16'h0026;
  localparam bit [15:0] A_DRIFT_TARGET    = 16'h0027;
  localparam bit [15:0] A_DRIFT_AVG       = 16'h0028;
  localparam bit [15:0] A_DRIFT_THRESHOLD = 16'h0029;
  localparam bit [15:0] A_DRIFT_CAPTURE   = 16'h002A;
  localparam bit [15:0] A_FAILOVER_EN     = 16'h002B;
  localparam bit [15:0] A_FCMD_PRIMARY    = 16'h002C;
  localparam bit [15:0] A_FAILOVER_LIMIT  = 16'h002D;
  localparam bit [15:0] A_R3_LATENCY      = 16'h002E;
  localparam bit [15:0] A_R3_BUFFERS      = 16'h002F;
  localparam bit [15:0] A_TP_DELAY        = 16'h0030;
  localparam bit [15:0] A_NOISE_FIRST     = 16'h0040;
  localparam bit [15:0] A_NOISE_LAST      = 16'h0041;
  localparam bit [15:0] A_NOISE_PERIOD    = 16'h0042;
  localparam bit [15:0] A_NOISE_THRESHOLD = 16'h0043;
  localparam bit [15:0] A_NOISE_AUTOMASK  = 16'h0044;
  localparam bit [15:0] A_NOISE_LIMIT     = 16'h0045;
  localparam bit [15:0] A_CH_CFG          = 16'h0100;
  localparam bit [15:0] A_TIMING_STATUS   = 16'h0200;
  localparam bit [15:0] A_FRAME_SBE_CNT   = 16'h0201;
  localparam bit [15:0] A_FRAME_DBE_CNT   = 16'h0202;
  localparam bit [15:0] A_WRITE_ERR_CNT   = 16'h0203;
  localparam bit [15:0] A_ORBIT_ERR_CNT   = 16'h0204;
  localparam bit [15:0] A_STROBE_ERR_CNT  = 16'h0205;
  localparam bit [15:0] A_BCID            = 16'h0206;
  localparam bit [15:0] A_EVCNT_LO        = 16'h0207;
  localparam bit [15:0] A_EVCNT_HI        = 16'h0208;
  localparam bit [15:0] A_XING            = 16'h0209;
  localparam bit [15:0] A_FRAME_NUM_LO    = 16'h020A;
  localparam bit [15:0] A_FRAME_NUM_HI    = 16'h020B;
  localparam bit [15:0] A_R3_NUM_LO       = 16'h020C;
  localparam bit [15:0] A_R3_NUM_HI       = 16'h020D;
  localparam bit [15:0] A_R3_MASK_ERR_CNT = 16'h020E;
  localparam bit [15:0] A_DROP_CNT        = 16'h0210;
  localparam bit [15:0] A_L1_SBE_CNT      = 16'h0220;
  localparam bit [15:0] A_L1_DBE_CNT      = 16'h0221;
  localparam bit [15:0] A_L1_STALE_CNT    = 16'h0222;
  localparam bit [15:0] A_READOUT_STATUS  = 16'h0228;
  localparam bit [15:0] A_BUSY_EVENT_CNT  = 16'h0229;
  localparam bit [15:0] A_STREAM_LOST_CNT = 16'h022A;
  localparam bit [15:0] A_R3_LOST_CNT     = 16'h022B;
  localparam bit [15:0] A_TP_IGNORED_CNT  = 16'h0230;
  localparam bit [15:0] A_TP_STATUS       = 16'h0231;
  localparam bit [15:0] A_SCAN_STATUS     = 16'h0238;
  localparam bit [15:0] A_HIST_LOST_CNT   = 16'h0239;
  localparam bit [15:0] A_SWAP_XING       = 16'h023A;
  localparam bit [15:0] A_DRIFT_STATUS    = 16'h0240;
  localparam bit [15:0] A_GAP_SENT_CNT    = 16'h0241;
  localparam bit [15:0] A_GAP_SKIP_CNT    = 16'h0242;
  localparam bit [15:0] A_GAP_VOID_CNT    = 16'h0243;
  localparam bit [15:0] A_DRIFT_REJ_CNT   = 16'h0244;
  localparam bit [15:0] A_MOVE_APPL_CNT   = 16'h0245;
  localparam bit [15:0] A_MOVE_REF_CNT    = 16'h0246;
  localparam bit [15:0] A_MOVE_DROP_CNT   = 16'h0247;
  localparam bit [15:0] A_FAILOVER_STATUS = 16'h0250;
  localparam bit [15:0] A_A_MISS_CNT      = 16'h0251;
  localparam bit [15:0] A_A_SBE_CNT       = 16'h0252;
  localparam bit [15:0] A_A_DBE_CNT       = 16'h0253;
  localparam bit [15:0] A_B_MISS_CNT      = 16'h0254;
  localparam bit [15:0] A_B_SBE_CNT       = 16'h0255;
  localparam bit [15:0] A_B_DBE_CNT       = 16'h0256;
  localparam bit [15:0] A_SWITCH_CNT      = 16'h0257;
  localparam bit [15:0] A_SUBST_CNT       = 16'h0258;
  localparam bit [15:0] A_MISMATCH_CNT    = 16'h0259;
  localparam bit [15:0] A_NOISE_STATUS    = 16'h0260;
  localparam bit [15:0] A_NOISE_BANK_NUM  = 16'h0261;
  localparam bit [15:0] A_NOISE_INTERVAL  = 16'h0262;
  localparam bit [15:0] A_NOISE_SKIP_CNT  = 16'h0263;
  localparam bit [15:0] A_NOISE_CUT_CNT   = 16'h0264;
  localparam bit [15:0] A_NOISE_MASK_CNT  = 16'h0265;
  localparam bit [15:0] A_NOISE_FLAG_CNT  = 16'h0266;
  localparam bit [15:0] A_NOISE_FLAGGED   = 16'h0270;
  localparam bit [15:0] A_AUTO_MASK       = 16'h0280;
  localparam bit [15:0] A_DRIFT_NET       = 16'h0300;
  localparam bit [15:0] A_TRIPLE          = 16'h0400;
  localparam bit [15:0] A_NOISE_COUNT     = 16'h0500;
  localparam bit [15:0] A_BCID_HIST       = 16'h1000;
  localparam bit [15:0] A_FINE_HIST       = 16'h4000;
  localparam bit [15:0] A_ACTIVE          = 16'h8000;

  localparam int CMD_BIT_COMMIT = 0;
  localparam int CMD_BIT_SWAP   = 1;
  localparam int CMD_BIT_RELEASE = 2;
  localparam int CMD_BIT_CLEAR  = 3;
  localparam int CMD_BIT_NOISE_RELEASE = 4;

  // Scan-monitor events for the cover points
  localparam int SCAN_ARMED        = 0;
  localparam int SCAN_IGNORED      = 1;
  localparam int SCAN_WAIT_FROZEN  = 2;
  localparam int SCAN_WAIT_SWEEP   = 3;
  localparam int SCAN_WAIT_DRAIN   = 4;
  localparam int SCAN_TAKEN        = 5;
  localparam int SCAN_RELEASE      = 6;
  localparam int SCAN_SPLIT_BEFORE = 7;
  localparam int SCAN_SPLIT_AT     = 8;
  localparam int SCAN_SPLIT_AFTER  = 9;

  // Stream decisions for the cover points
  localparam int STREAM_LOST_CAP   = 0;
  localparam int STREAM_LOST_FULL  = 1;
  localparam int STREAM_LOST_LIMIT = 2;
  localparam int STREAM_SAME_XING  = 3;
  localparam int STREAM_SLOTS_NONE = 4;
  localparam int STREAM_SLOTS_ALL  = 5;

  // Event word types
  localparam bit [3:0] WT_HDR0    = 4'hA;
  localparam bit [3:0] WT_HDR1    = 4'hB;
  localparam bit [3:0] WT_XING    = 4'hC;
  localparam bit [3:0] WT_HIT     = 4'h8;
  localparam bit [3:0] WT_TRAILER = 4'hE;
  localparam bit [3:0] WT_FRAME0  = 4'h9;
  localparam bit [3:0] WT_FRAME1  = 4'hD;
  localparam bit [3:0] WT_PKT0    = 4'h6;
  localparam bit [3:0] WT_PKT1    = 4'h7;

  // Request kinds of the record intake, in their order within a crossing
  localparam int REQ_STREAM = 0;
  localparam int REQ_L1A    = 1;
  localparam int REQ_R3     = 2;

  // =========================================================================
  // Fast-command frame code
  // =========================================================================
  class ctc_frame_code;

    static function int data_position(int i);
      int positions[11] = '{3, 5, 6, 7, 9, 10, 11, 12, 13, 14, 15};
      return positions[i];
    endfunction

    // Wire frame: the code word XORed with the pattern
    static function bit [15:0] encode(bit [10:0] data);
      bit [15:0] frame;
      frame = '0;
      for (int i = 0; i < 11; i++) frame[data_position(i)] = data[i];
      for (int j = 0; j < 4; j++) begin
        bit parity;
        parity = 1'b0;
        for (int p = 1; p < 16; p++)
          if (p[j] && p != (1 << j)) parity ^= frame[p];
        frame[1 << j] = parity;
      end
      frame[0] = ^frame[15:1];
      return frame ^ FRAME_XOR;
    endfunction

    // Outcome of a wire frame: FRAME_CLEAN, FRAME_CORR or FRAME_DOUBLE
    static function int decode(bit [15:0] sent, output bit [10:0] data);
      int syndrome;
      bit total;
      bit [15:0] frame;
      bit [15:0] fixed;
      frame = sent ^ FRAME_XOR;
      syndrome = 0;
      for (int p = 1; p < 16; p++) if (frame[p]) syndrome ^= p;
      total = ^frame;
      fixed = frame;
      data  = '0;
      if (total) fixed[syndrome] = ~fixed[syndrome];
      for (int i = 0; i < 11; i++) data[i] = fixed[data_position(i)];
      if (total) return FRAME_CORR;
      if (syndrome != 0) return FRAME_DOUBLE;
      return FRAME_CLEAN;
    endfunction

  endclass

  // =========================================================================
  // Register space
  // =========================================================================
  // A settings object is one version of the static registers, keyed by
  // address. The configuration keeps the shadow and the committed versions.
  class ctc_settings;
    bit [15:0] value[int];

    function ctc_settings copy();
      ctc_settings c = new();
      foreach (value[a]) c.value[a] = value[a];
      return c;
    endfunction

    function bit [15:0] get(int address);
      if (value.exists(address)) return value[address];
      return '0;
    endfunction

    function int phase();          return get(A_PHASE) & 16'h3F;             endfunction
    function int dead_time();      return get(A_DEAD_TIME) & 16'h3F;         endfunction
    function int l1a_delay();      return get(A_L1A_DELAY) & 16'hF;          endfunction
    function int skew(int sel);    return get(sel ? A_SKEW_B : A_SKEW_A) & 16'hF; endfunction
    function int skew_sel();       return get(A_SKEW_SEL) & 16'hF;           endfunction
    function int l1_latency();     return get(A_L1_LATENCY) & 16'h1FF;       endfunction
    function int win_len();        return get(A_WINDOW) & 16'h7;             endfunction
    function int win_pre();        return (get(A_WINDOW) >> 4) & 16'h7;      endfunction
    function int ecr_reset();      return {get(A_ECR_RESET_HI) & 16'hFF, get(A_ECR_RESET_LO)}; endfunction
    function int road_width();     return get(A_ROAD_WIDTH) & 16'h3;         endfunction
    function int busy_threshold(); return get(A_BUSY_THRESHOLD) & 16'h1F;    endfunction
    function int tp_fine(int b);   return get(A_TP_DELAY + b) & 16'h3F;      endfunction
    function int tp_coarse(int b); return (get(A_TP_DELAY + b) >> 8) & 16'h7; endfunction
    function int tp_width();       return get(A_TP_WIDTH) & 16'h3F;          endfunction
    function int tp_mask();        return get(A_TP_BOARD_MASK);              endfunction
    function int cal_count();      return get(A_CAL_COUNT) & 16'hFF;         endfunction
    function int cal_spacing();    return get(A_CAL_SPACING) & 16'hFF;       endfunction
    function int fine_off(int c);  return get(A_CH_CFG + c) & 16'h3F;        endfunction
    function int coarse_off(int c);return (get(A_CH_CFG + c) >> 8) & 16'hF;  endfunction
    function bit ch_mask(int c);   return get(A_CH_CFG + c) >> 15;           endfunction
    function int hist_board();     return get(A_HIST_BOARD) & 16'hF;         endfunction
    function bit stream_en();      return get(A_STREAM_EN) & 16'h1;          endfunction
    function int stream_slots();   return get(A_STREAM_SLOTS) & 16'h1F;      endfunction
    function bit drift_en();        return get(A_DRIFT_EN) & 16'h1;          endfunction
    function int gap_bcid();        return get(A_GAP_BCID) & 16'hFFF;        endfunction
    function int drift_period();    return get(A_DRIFT_PERIOD) & 16'hFF;     endfunction
    function int drift_xing();      return get(A_DRIFT_XING) & 16'h1F;       endfunction
    function int drift_target();    return get(A_DRIFT_TARGET) & 16'h3F;     endfunction
    function int drift_avg();       return get(A_DRIFT_AVG) & 16'h7;         endfunction
    function int drift_threshold(); return get(A_DRIFT_THRESHOLD) & 16'hF;   endfunction
    function int drift_capture();   return get(A_DRIFT_CAPTURE) & 16'hF;     endfunction
    function bit failover_en();     return get(A_FAILOVER_EN) & 16'h1;       endfunction
    function bit fcmd_primary();    return get(A_FCMD_PRIMARY) & 16'h1;      endfunction
    function int failover_limit();  return get(A_FAILOVER_LIMIT) & 16'hFF;   endfunction
    function int noise_first();     return get(A_NOISE_FIRST) & 16'hFFF;     endfunction
    function int noise_last();      return get(A_NOISE_LAST) & 16'hFFF;      endfunction
    function int noise_period();    return get(A_NOISE_PERIOD) & 16'hF;      endfunction
    function int noise_threshold(); return get(A_NOISE_THRESHOLD);           endfunction
    function bit noise_automask();  return get(A_NOISE_AUTOMASK) & 16'h1;    endfunction
    function int noise_limit();     return get(A_NOISE_LIMIT) & 16'h1FF;     endfunction
    function int r3_latency();      return get(A_R3_LATENCY) & 16'h1FF;      endfunction
    function int r3_buffers();      return get(A_R3_BUFFERS) & 16'h1F;       endfunction

    // Whether any noise monitor setting differs from another version's
    function bit noise_differs(ctc_settings other);
      for (int a = A_NOISE_FIRST; a <= A_NOISE_LIMIT; a++)
        if (get(a) != other.get(a)) return 1;
      return 0;
    endfunction

    // Command type to its delay, for a decode with these settings
    function int cmd_delay(int kind);
      case (kind)
        CMD_L1A: return l1a_delay();
        CMD_BCR: return skew(skew_sel() >> 0 & 1);
        CMD_ECR: return skew(skew_sel() >> 1 & 1);
        CMD_TP:  return skew(skew_sel() >> 2 & 1);
        default: return skew(skew_sel() >> 3 & 1);
      endcase
    endfunction
  endclass

  class ctc_config;
    int n_boards;
    int n_ch;
    ctc_settings shadow;
    ctc_settings version[$];
    longint      version_from[$];
    int          range_err_cnt;
    bit          range_err;
    int          commit_cnt;
    bit          commit_armed;
    bit          commit_fast;
    longint      commit_xing;
    longint      commit_lo;
    longint      commit_hi;
    longint      write_lo;
    longint      write_hi;
    int          scrub_cnt;
    bit          commit_refused;
    int          commit_refused_cnt;
    bit          parity_bad[int];
    longint      fc_done[int];
    string       warnings[$];

    function new(int n_boards);
      this.n_boards = n_boards;
      this.n_ch     = 16 * n_boards;
      reset();
    endfunction

    function void reset();
      shadow = new();
      shadow.value[A_PHASE]          = 0;
      shadow.value[A_DEAD_TIME]      = 4;
      shadow.value[A_L1A_DELAY]      = 0;
      shadow.value[A_SKEW_A]         = 0;
      shadow.value[A_SKEW_B]         = 0;
      shadow.value[A_SKEW_SEL]       = 16'hC;
      shadow.value[A_L1_LATENCY]     = 400;
      shadow.value[A_WINDOW]         = 16'h0013;
      shadow.value[A_ECR_RESET_LO]   = 0;
      shadow.value[A_ECR_RESET_HI]   = 0;
      shadow.value[A_ROAD_WIDTH]     = 1;
      shadow.value[A_BUSY_THRESHOLD] = 2;
      // Bits of boards beyond N_BOARDS are reserved
      shadow.value[A_TP_BOARD_MASK]  = 16'((32'd1 << n_boards) - 1);
      shadow.value[A_TP_WIDTH]       = 8;
      shadow.value[A_CAL_COUNT]      = 1;
      shadow.value[A_CAL_SPACING]    = 16;
      shadow.value[A_HIST_BOARD]     = 0;
      shadow.value[A_STREAM_EN]      = 0;
      shadow.value[A_STREAM_SLOTS]   = 8;
      shadow.value[A_DRIFT_EN]        = 0;
      shadow.value[A_GAP_BCID]        = 3500;
      shadow.value[A_DRIFT_PERIOD]    = 1;
      shadow.value[A_DRIFT_XING]      = 10;
      shadow.value[A_DRIFT_TARGET]    = 0;
      shadow.value[A_DRIFT_AVG]       = 2;
      shadow.value[A_DRIFT_THRESHOLD] = 1;
      shadow.value[A_DRIFT_CAPTURE]   = 4;
      shadow.value[A_FAILOVER_EN]     = 1;
      shadow.value[A_FCMD_PRIMARY]    = 0;
      shadow.value[A_FAILOVER_LIMIT]  = 16;
      shadow.value[A_R3_LATENCY]      = 400;
      shadow.value[A_R3_BUFFERS]      = 8;
      shadow.value[A_NOISE_FIRST]     = 3444;
      shadow.value[A_NOISE_LAST]      = 3546;
      shadow.value[A_NOISE_PERIOD]    = 4;
      shadow.value[A_NOISE_THRESHOLD] = 100;
      shadow.value[A_NOISE_AUTOMASK]  = 0;
      shadow.value[A_NOISE_LIMIT]     = 16;
      for (int b = 0; b < n_boards; b++) shadow.value[A_TP_DELAY + b] = 0;
      for (int c = 0; c < n_ch; c++) shadow.value[A_CH_CFG + c] = 0;
      version.delete();
      version_from.delete();
      version.push_back(shadow.copy());
      version_from.push_back(0);
      range_err_cnt = 0;
      range_err     = 0;
      commit_cnt    = 0;
      commit_armed  = 0;
      write_lo      = -1000;
      write_hi      = -1000;
      fc_done.delete();
      scrub_cnt     = 0;
      commit_refused     = 0;
      commit_refused_cnt = 0;
      parity_bad.delete();
    endfunction

    function bit is_static(int address);
      return shadow.value.exists(address);
    endfunction

    // Settings in force in crossing x
    function ctc_settings at(longint x);
      for (int i = version.size() - 1; i > 0; i--)
        if (version_from[i] <= x) return version[i];
      return version[0];
    endfunction

    function void count_range_error();
      if (range_err_cnt < 65535) range_err_cnt++;
      range_err = 1;
    endfunction

    // Shadow write with the legal ranges of the register map
    function bit write_static(int address, bit [15:0] data);
      bit [15:0] v;
      int len, pre;
      if (address == A_PHASE) begin
        v = data & 16'h3F;
        if (v > 39) begin count_range_error(); return 0; end
      end else if (address == A_DEAD_TIME) v = data & 16'h3F;
      else if (address inside {A_L1A_DELAY, A_SKEW_A, A_SKEW_B, A_SKEW_SEL}) v = data & 16'hF;
      else if (address inside {A_L1_LATENCY, A_R3_LATENCY}) begin
        v = data & 16'h1FF;
        if (v < 16)  begin v = 16;  count_range_error(); end
        if (v > 480) begin v = 480; count_range_error(); end
      end else if (address == A_WINDOW) begin
        bit clamped;
        clamped = 0;
        len = data & 16'h7;
        pre = (data >> 4) & 16'h7;
        if (len < 1) begin len = 1; clamped = 1; end
        if (len > 5) begin len = 5; clamped = 1; end
        if (pre > len - 1) begin pre = len - 1; clamped = 1; end
        if (clamped) count_range_error();
        v = (pre << 4) | len;
      end else if (address == A_ECR_RESET_LO) v = data;
      else if (address == A_ECR_RESET_HI) v = data & 16'hFF;
      else if (address == A_ROAD_WIDTH) begin
        v = data & 16'h3;
        if (v > 2) begin v = 2; count_range_error(); end
      end else if (address == A_BUSY_THRESHOLD) begin
        v = data & 16'h1F;
        if (v > 16) begin v = 16; count_range_error(); end
      end else if (address == A_TP_BOARD_MASK) v = data & 16'((32'd1 << n_boards) - 1);
      else if (address == A_TP_WIDTH) begin
        v = data & 16'h3F;
        if (v < 1) begin v = 1; count_range_error(); end
      end else if (address inside {A_CAL_COUNT, A_CAL_SPACING}) begin
        v = data & 16'hFF;
        if (v < 1) begin v = 1; count_range_error(); end
      end else if (address == A_HIST_BOARD) v = data & 16'hF;
      else if (address == A_STREAM_EN) v = data & 16'h1;
      else if (address == A_STREAM_SLOTS) begin
        v = data & 16'h1F;
        if (v > EVENT_SLOTS) begin v = EVENT_SLOTS; count_range_error(); end
      end
      else if (address == A_R3_BUFFERS) begin
        v = data & 16'h1F;
        if (v < 1)          begin v = 1;          count_range_error(); end
        if (v > R3_BUFFERS) begin v = R3_BUFFERS; count_range_error(); end
      end
      else if (address == A_DRIFT_EN) v = data & 16'h1;
      else if (address == A_GAP_BCID) begin
        v = data & 16'hFFF;
        if (v < GAP_BCID_MIN) begin v = GAP_BCID_MIN; count_range_error(); end
        if (v > BCID_LAST)    begin v = BCID_LAST;    count_range_error(); end
      end else if (address == A_DRIFT_PERIOD) begin
        v = data & 16'hFF;
        if (v < 1) begin v = 1; count_range_error(); end
      end else if (address == A_DRIFT_XING) v = data & 16'h1F;
      else if (address == A_DRIFT_TARGET) begin
        v = data & 16'h3F;
        if (v > 39) begin count_range_error(); return 0; end
      end else if (address == A_DRIFT_AVG) begin
        v = data & 16'h7;
        if (v > 4) begin v = 4; count_range_error(); end
      end else if (address == A_DRIFT_THRESHOLD) begin
        v = data & 16'hF;
        if (v < 1) begin v = 1; count_range_error(); end
      end else if (address == A_DRIFT_CAPTURE) v = data & 16'hF;
      else if (address inside {A_FAILOVER_EN, A_FCMD_PRIMARY}) v = data & 16'h1;
      else if (address == A_FAILOVER_LIMIT) begin
        v = data & 16'hFF;
        if (v < 1) begin v = 1; count_range_error(); end
      end
      else if (address inside {A_NOISE_FIRST, A_NOISE_LAST}) begin
        v = data & 16'hFFF;
        if (v > NOISE_LAST_MAX) begin v = NOISE_LAST_MAX; count_range_error(); end
      end else if (address == A_NOISE_PERIOD) begin
        v = data & 16'hF;
        if (v > NOISE_PERIOD_MAX) begin v = NOISE_PERIOD_MAX; count_range_error(); end
      end else if (address == A_NOISE_THRESHOLD) v = data;
      else if (address == A_NOISE_AUTOMASK) v = data & 16'h1;
      else if (address == A_NOISE_LIMIT) begin
        v = data & 16'h1FF;
        if (v > NOISE_LIMIT_MAX) begin v = NOISE_LIMIT_MAX; count_range_error(); end
      end
      else if (address >= A_TP_DELAY && address < A_TP_DELAY + 16) begin
        v = data & 16'h073F;
        if ((v & 16'h3F) > 39) begin count_range_error(); return 0; end
      end else begin
        v = data & 16'h8F3F;
        if ((v & 16'h3F) > 39) begin count_range_error(); return 0; end
      end
      shadow.value[address] = v;
      if (parity_bad.exists(address)) parity_bad.delete(address);
      return 1;
    endfunction

    // A shadow bit flipped behind the parity
    function void upset_shadow(int address, bit [15:0] mask);
      shadow.value[address] ^= mask;
      parity_bad[address] = 1;
    endfunction

    // A shadow write completed somewhere in the cycles lo to hi
    function void note_write(longint lo, longint hi);
      write_lo = lo;
      write_hi = hi;
    endfunction

    // A commit request completed in the cycles lo to hi; a fast-command
    // request also names its decode crossing
    function void arm_commit(longint lo, longint hi, bit fast, longint x);
      commit_armed = 1;
      commit_lo    = lo;
      commit_hi    = hi;
      commit_fast  = fast;
      commit_xing  = x;
    endfunction

    // Orbit boundary of crossing x, whose phase 0 is cycle cb. Placements
    // that the commit rule leaves free are reported, so that a test never
    // depends on them.
    function bit boundary(longint x, longint cb);
      if (!commit_armed) return 0;
      // A request completed at or before (B,0) is taken at B
      if (commit_fast) begin
        if (x <= commit_xing) return 0;
      end else begin
        if (cb < commit_lo) return 0;
        if (cb < commit_hi)
          warnings.push_back($sformatf("commit request near boundary %0d", x));
      end
      if (write_hi > cb && write_lo <= cb)
        warnings.push_back($sformatf("shadow write at boundary %0d", x));
      commit_armed = 0;
      if (parity_bad.size() > 0) begin
        commit_refused = 1;
        if (commit_refused_cnt < 65535) commit_refused_cnt++;
        return 0;
      end
      commit_refused = 0;
      version.push_back(shadow.copy());
      version_from.push_back(x);
      if (commit_cnt < 65535) commit_cnt++;
      while (version.size() > 8) begin
        void'(version.pop_front());
        void'(version_from.pop_front());
      end
      return 1;
    endfunction
  endclass

  // =========================================================================
  // Hits, records, primitives and events
  // =========================================================================
  class ctc_entry;
    longint xing;
    int     fine;
    int     tot;
    bit     double_flag;
    bit     complete;
  endclass

  class ctc_hit;
    longint    t0;
    longint    start_word;
    int        dead;
    bit        trailing_seen;
    longint    te;
    bit        double_flag;
    ctc_entry  entry;
    bit        open;
  endclass

  // Outcome of one leading edge, for cover points
  class ctc_hit_info;
    int carry;
    int coarse;
    int outcome;
  endclass

  class ctc_channel;
    bit        last;
    ctc_hit    active;
    ctc_entry  queue[$];
  endclass

  class ctc_record;
    longint   xing;
    bit       nodata;
    bit [MAX_CH-1:0] map;
    int       count;
    int       slot_ch[REC_SLOTS];
    int       slot_fine[REC_SLOTS];
    int       slot_tot[REC_SLOTS];
    bit       slot_double[REC_SLOTS];
    int       bcid;
    bit       trunc;
    bit       overflow;
    int       sbe_words;
    int       dbe_words;
    bit       dbe;

    function new(longint xing);
      this.xing = xing;
      map = '0;
      foreach (slot_ch[j]) begin
        slot_ch[j] = 0; slot_fine[j] = 0; slot_tot[j] = 0; slot_double[j] = 0;
      end
    endfunction
  endclass

  class ctc_primitive;
    longint     xing;
    bit [11:0]  bcid;
    bit [2:0]   count;
    bit [23:0]  strip;
    bit [15:0]  layers;
    bit         overflow;

    function string sprint();
      return $sformatf("xing=%0d bcid=%0d count=%0d strip=%06h layers=%04h ovf=%0d",
                       xing, bcid, count, strip, layers, overflow);
    endfunction
  endclass

  class ctc_l1a;
    longint decode;
    longint target;
    longint release_xing;
    longint trig;
    longint first;
    int     win_len;
    int     l1id;
    longint arrival;
  endclass

  // Stream request of one frame, crossings first to first+length-1
  class ctc_stream_req;
    longint first;
    int     length;
    int     bcid;
    int     number;
    longint release_xing;
    longint arrival;
  endclass

  // Regional readout request: decode, target and read crossing T, fixed at
  // decode; number at release
  class ctc_r3;
    longint   decode;
    longint   target;
    longint   trig;
    bit [3:0] mask;
    bit       floss;
    longint   release_xing;
    int       number;
    longint   arrival;
  endclass

  class ctc_event;
    int        l1id;
    bit        busy;
    // A packet carries its request number in l1id and T in trig
    bit        packet;
    bit [3:0]  mask;
    bit        lost_flag_r3;
    bit        floss_flag;
    longint    record_take;
    // Packer choice: cycle taken (-1 before) and the ordinal of an event
    // or frame since reset
    longint    chosen_cycle = -1;
    longint    ordinal = -1;
    // A frame carries its number in l1id and its first crossing in first
    bit        frame;
    int        length;
    bit        lost_flag;
    longint    trig;
    longint    first;
    longint    release_xing;
    bit [31:0] words[$];
    // Header 1 of the busy form, of a busy event in a run after its first
    // L1ID, and the form taken at the enqueue cycle: 0 own BCID, 1 run,
    // 2 run member that takes the descriptor again after L1ID_NA splits it
    bit [31:0] busy_header1;
    bit [31:0] run_header1;
    int        run_form;
    longint    enqueue_cycle;
    int        entries_in_use;
    // A run member past the last entry, sent with L1ID_NA and L1ID 0
    bit        l1id_na;
    // Window positions whose records hold hits a strobe at a wrong phase
    // leaves open, and the first block word of every position (words 2 on)
    int        open_pos[$];
    int        pos_first[6];

    function string sprint();
      string s;
      if (packet) s = $sformatf("packet=%06h mask=%1h T=%0d lost=%0d floss=%0d released=%0d enqueued=%0d words=%0d:",
                                l1id, mask, trig, lost_flag_r3, floss_flag, release_xing, enqueue_cycle,
                                words.size());
      else if (frame) s = $sformatf("frame=%06h F=%0d length=%0d lost=%0d released=%0d words=%0d:", l1id,
                                    first, length, lost_flag, release_xing, words.size());
      else s = $sformatf("l1id=%06h busy=%0d run form=%0d T=%0d enqueued=%0d at %0d entries words=%0d:",
                         l1id, busy, run_form, trig, enqueue_cycle, entries_in_use, words.size());
      foreach (words[i]) s = {s, $sformatf(" %08h", words[i])};
      return s;
    endfunction
  endclass


  // =========================================================================
  // Timing-scan monitor
  // =========================================================================
  // Two banks of the fine-time, BCID and three-bunch histograms. Times that
  // the specification leaves open (sweep length, drain after S+512) are
  // taken from what the testbench has seen, and a prediction that depends on
  // them is reported as unknown.
  class ctc_scan;
    int      n_boards;
    int      n_ch;
    int      fine[2][];
    int      bcid_hist[2][BCID_BINS];
    int      triple[2][16][4];
    int      active;

    // Swap and bank state
    bit      swapped;
    longint  swap_xing;
    bit      swap_armed;
    longint  swap_lo;
    longint  swap_hi;
    bit      swap_waiting;
    bit      draining;
    bit      frozen_valid;
    longint  frozen_cycle;
    bit      sweeping;
    longint  sweep_lo;
    bit      ready;
    int      lost_cnt;
    bit      lost;
    int      swaps;

    // A request armed directly, and where a waiting one was made
    bit      swap_direct;
    int      wait_from;
    bit      sweep_release;

    // Fine-time increments may be lost while the test overloads the
    // monitor; such a bank and the lost count are then not predicted
    bit      overload;
    bit      lossy[2];
    bit      lost_known;

    // Load of the last LOAD_XINGS record closes against the load at which
    // section 12.1 has every hit counted: one crossing with every channel
    // hit, plus random hits at 2% occupancy, which lie within five standard
    // deviations of their mean in a window. Every increment of a window
    // above it, or made while the test overloads the monitor, may be lost,
    // and so may those of the LOAD_XINGS closes after.
    localparam int LOAD_XINGS = 64;
    int      load_limit;
    int      load_ring[LOAD_XINGS];
    bit      load_flagged[LOAD_XINGS];
    int      load_bank[LOAD_XINGS];
    int      load_epoch[LOAD_XINGS];
    int      bank_epoch[2];
    int      load_pos;
    int      load_sum;
    int      load_now;
    bit      load_forced;
    int      load_tail;
    int      load_most;
    longint  losable;

    // Events for the cover points, taken by the testbench
    int      cover_log[$];

    // Activity while the counting state is unknown is reported when strict
    bit      strict;
    string   warnings[$];

    // Totals since HIST_READY, whatever the bank, and their values at the
    // last swap
    longint  fine_total;
    longint  l1a_total;
    longint  channel_total[];
    longint  channel_at_swap[];

    function new(int n_boards);
      this.n_boards = n_boards;
      n_ch = 16 * n_boards;
      for (int b = 0; b < 2; b++) fine[b] = new[n_ch * BINS];
      channel_total   = new[n_ch];
      channel_at_swap = new[n_ch];
      load_limit      = n_ch + int'($ceil(0.02 * n_ch * LOAD_XINGS + 5.0 * $sqrt(0.02 * 0.98 * n_ch * LOAD_XINGS)));
      reset(0);
    endfunction

    function void clear_bank(int b);
      bank_epoch[b]++;
      for (int i = 0; i < fine[b].size(); i++) fine[b][i] = 0;
      for (int n = 0; n < BCID_BINS; n++) bcid_hist[b][n] = 0;
      for (int g = 0; g < 16; g++) for (int k = 0; k < 4; k++) triple[b][g][k] = 0;
      lossy[b] = 0;
    endfunction

    function void reset(longint cycle);
      clear_bank(0);
      clear_bank(1);
      active       = 0;
      swapped      = 0;
      swap_xing    = 0;
      swap_armed   = 0;
      swap_waiting = 0;
      draining     = 0;
      frozen_valid = 0;
      sweeping     = 1;
      sweep_lo     = cycle;
      ready        = 0;
      lost_cnt     = 0;
      lost         = 0;
      swap_direct   = 0;
      wait_from     = 0;
      sweep_release = 0;
      overload      = 0;
      lost_known    = 1;
      foreach (load_ring[i]) begin
        load_ring[i]    = 0;
        load_flagged[i] = 0;
      end
      load_pos      = 0;
      load_sum      = 0;
      load_now      = 0;
      load_forced   = 0;
      load_tail     = 0;
      load_most     = 0;
      losable       = 0;
      fine_total   = 0;
      l1a_total    = 0;
      foreach (channel_total[c]) begin
        channel_total[c]   = 0;
        channel_at_swap[c] = 0;
      end
    endfunction

    // The testbench read SWEEP_BUSY 0 (and HIST_READY 1) in this cycle
    function void sweep_seen_done(longint cycle);
      if (!sweeping) return;
      sweeping = 0;
      ready    = 1;
      sweep_release = 0;
      if (swap_waiting) begin
        // Counted from the end of the sweep, known to lie in [sweep_lo, cycle]
        swap_waiting = 0;
        swap_armed   = 1;
        swap_direct  = 0;
        swap_lo      = sweep_lo;
        swap_hi      = cycle;
      end
    endfunction

    // CMD write completed somewhere in the cycles lo to hi
    function void command(bit [15:0] data, longint lo, longint hi, longint xing);
      if (data[CMD_BIT_RELEASE] && frozen_valid) begin
        frozen_valid  = 0;
        clear_bank(1 - active);
        sweeping      = 1;
        sweep_lo      = lo;
        sweep_release = 1;
        cover_log.push_back(SCAN_RELEASE);
      end
      if (!data[CMD_BIT_SWAP]) return;
      if (swap_armed)
        cover_log.push_back(SCAN_IGNORED);
      else if (swap_waiting)
        warnings.push_back($sformatf("swap requested in crossing %0d while another waits", xing));
      else if (frozen_valid || sweeping || draining) begin
        swap_waiting = 1;
        wait_from    = draining ? SCAN_WAIT_DRAIN : sweeping ? SCAN_WAIT_SWEEP : SCAN_WAIT_FROZEN;
        cover_log.push_back(wait_from);
      end else begin
        swap_armed  = 1;
        swap_direct = 1;
        swap_lo     = lo;
        swap_hi     = hi;
        cover_log.push_back(SCAN_ARMED);
      end
    endfunction

    // Record close of crossing x in the given cycle: the swap decision, then
    // the fine-time and BCID increments of the record
    function void begin_record(longint x, int bcid, longint cycle);
      step_load();
      if (swap_waiting && sweeping && bcid == 0 && cycle >= sweep_lo + SWAP_GUARD)
        warnings.push_back($sformatf("boundary %0d while a waiting swap depends on a sweep end not yet seen", x));
      if (swap_armed && bcid == 0 && cycle >= swap_lo + SWAP_GUARD) begin
        if (cycle < swap_hi + SWAP_GUARD)
          warnings.push_back($sformatf("swap request near the record close of crossing %0d", x));
        swap_armed   = 0;
        swap_direct  = 0;
        swapped      = 1;
        swap_xing    = x;
        active       = 1 - active;
        draining     = 1;
        frozen_valid = 0;
        swaps++;
        cover_log.push_back(SCAN_TAKEN);
        foreach (channel_total[c]) channel_at_swap[c] = channel_total[c];
      end
      if (draining && x == swap_xing + FROZEN_XINGS) begin
        draining     = 0;
        frozen_valid = 1;
        frozen_cycle = cycle;
      end
    endfunction

    // The increments of the record closed last enter the window
    function void step_load();
      load_sum -= load_ring[load_pos];
      load_ring[load_pos]    = load_now;
      load_flagged[load_pos] = 0;
      load_bank[load_pos]    = active;
      load_epoch[load_pos]   = bank_epoch[active];
      load_sum += load_now;
      if (load_sum > load_most) load_most = load_sum;
      if (load_tail > 0) begin
        load_tail--;
        flag_load(load_pos);
      end
      if (load_sum > load_limit || load_forced) begin
        foreach (load_ring[i]) flag_load(i);
        load_tail = LOAD_XINGS;
      end
      load_pos    = (load_pos + 1) % LOAD_XINGS;
      load_now    = 0;
      load_forced = 0;
    endfunction

    // The increments of window slot i may be lost, and so may words of the
    // bank they went to, unless it was swept since
    function void flag_load(int i);
      if (load_flagged[i] || load_ring[i] == 0) return;
      load_flagged[i] = 1;
      losable += load_ring[i];
      if (ready && bank_epoch[load_bank[i]] == load_epoch[i]) lossy[load_bank[i]] = 1;
    endfunction

    // HIST_LOST_CNT lies in [low, high] unless an overload hid it
    function bit lost_range(output int low, output int high);
      low  = lost_cnt;
      high = (lost_cnt + losable > HIST_MAX) ? HIST_MAX : int'(lost_cnt + losable);
      return lost_known;
    endfunction

    function bit counting(bit nonzero, string what);
      if (ready) return 1;
      if (nonzero && strict) warnings.push_back({what, " before HIST_READY was seen"});
      return 0;
    endfunction

    // The block counts losses from its own HIST_READY, which the testbench
    // may not have read yet, so an overload hides the lost count first
    function void count_fine(int c, int f);
      load_now++;
      if (overload) load_forced = 1;
      if (overload) lost_known = 0;
      if (!counting(1, "fine-time increment")) return;
      if (overload) lossy[active] = 1;
      if (fine[active][c * BINS + f] < HIST_MAX) fine[active][c * BINS + f]++;
      fine_total++;
      channel_total[c]++;
    endfunction

    function void count_bcid(int bcid, int hits);
      if (!counting(hits != 0, "BCID increment")) return;
      bcid_hist[active][bcid] += hits;
      if (bcid_hist[active][bcid] > HIST_MAX) bcid_hist[active][bcid] = HIST_MAX;
    endfunction

    // Three-bunch update of one L1A; hits[b][k] for T-1, T, T+1
    function void count_l1a(longint t, int hits[16][3]);
      int b;
      if (!counting(1, "three-bunch update")) return;
      b = (swapped && t < swap_xing) ? 1 - active : active;
      if (swapped && t >= swap_xing - 1 && t <= swap_xing + 1)
        cover_log.push_back(SCAN_SPLIT_AT + int'(t - swap_xing));
      if (b != active && !draining)
        warnings.push_back($sformatf("three-bunch update of T=%0d after its bank was frozen", t));
      for (int g = 0; g < n_boards; g++) begin
        for (int k = 0; k < 3; k++) begin
          triple[b][g][k] += hits[g][k];
          if (triple[b][g][k] > TRIPLE_MAX) triple[b][g][k] = TRIPLE_MAX;
        end
        if (triple[b][g][3] < TRIPLE_MAX) triple[b][g][3]++;
      end
      l1a_total++;
    endfunction

    // A refused L1A takes back the update made at its release. A count
    // that saturated in between is left as it is.
    function void uncount_l1a(longint t, int hits[16][3]);
      int b;
      if (!ready) return;
      b = (swapped && t < swap_xing) ? 1 - active : active;
      for (int g = 0; g < n_boards; g++) begin
        for (int k = 0; k < 3; k++)
          if (triple[b][g][k] < TRIPLE_MAX) triple[b][g][k] -= hits[g][k];
        if (triple[b][g][3] < TRIPLE_MAX) triple[b][g][3]--;
      end
      l1a_total--;
    endfunction

    function void clear_counters();
      lost_cnt = 0;
      lost     = 0;
    endfunction

    // The testbench found the count read equal to the increments missing
    // from the frozen bank, on top of the count known before the overload
    function void lost_seen(int count);
      if (count != lost_cnt) lost = 1;
      lost_cnt   = count;
      lost_known = 1;
      losable    = 0;
    endfunction

    // Frozen-bank reads and status; returns 0 when the value is not known
    function bit read(bit [15:0] address, longint xing, longint cycle, output bit [15:0] value);
      int fb;
      bit known_frozen;
      value = 0;
      fb = 1 - active;
      // FROZEN_VALID is known 0 before the close of S+512 and known 1 some
      // crossings after it, once the queued increments have drained
      known_frozen = !sweeping && (!draining || xing < swap_xing + FROZEN_XINGS + CLOSE_XINGS) &&
                     (!frozen_valid || cycle >= frozen_cycle + 400);
      case (address)
        A_SCAN_STATUS: begin
          // A request armed by itself does not wait, so SWAP_PENDING is 0;
          // one armed at the end of a sweep is left open
          if (!known_frozen || (swap_armed && !swap_direct) || !lost_known || (losable > 0 && !lost)) return 0;
          value = {11'd0, lost, 1'b0, swap_waiting, frozen_valid, ready};
          return 1;
        end
        A_HIST_LOST_CNT: begin
          if (!lost_known || losable > 0) return 0;
          value = 16'(lost_cnt);
          return 1;
        end
        A_SWAP_XING: begin
          value = swapped ? 16'(swap_xing) : 16'd0;
          return 1;
        end
        default: ;
      endcase
      if (!known_frozen) return 0;
      if (address >= A_TRIPLE && address < A_TRIPLE + 128) begin
        int g, k, v;
        g = (address - A_TRIPLE) / 8;
        k = (address - A_TRIPLE) % 8;
        if (!frozen_valid || g >= n_boards) return 1;
        v = triple[fb][g][k / 2];
        value = (k % 2) ? 16'(v >> 16) : 16'(v);
        return 1;
      end
      if (address >= A_BCID_HIST && address < A_FINE_HIST) begin
        int n;
        n = address - A_BCID_HIST;
        if (frozen_valid && n < BCID_BINS) value = 16'(bcid_hist[fb][n]);
        return 1;
      end
      if (address >= A_FINE_HIST && address < A_ACTIVE) begin
        int c, f;
        c = (address - A_FINE_HIST) / 64;
        f = (address - A_FINE_HIST) % 64;
        if (frozen_valid && lossy[fb]) return 0;
        if (frozen_valid && c < n_ch && f < BINS) value = 16'(fine[fb][c * BINS + f]);
        return 1;
      end
      return 0;
    endfunction
  endclass

  // =========================================================================
  // Register value history
  // =========================================================================
  // Values a status register held, each with the cycles it may have been
  // visible in. A change placed in the cycles lo to hi makes the new value
  // visible from lo and leaves the old one visible up to hi.
  class ctc_history;
    int     value[int][$];
    longint from_cycle[int][$];
    longint until_cycle[int][$];

    function void clear();
      value.delete();
      from_cycle.delete();
      until_cycle.delete();
    endfunction

    function void set(int address, int v, longint lo, longint hi);
      int last;
      if (value.exists(address) && value[address].size() > 0) begin
        last = value[address].size() - 1;
        if (value[address][last] == v) return;
        until_cycle[address][last] = hi;
      end
      value[address].push_back(v);
      from_cycle[address].push_back(lo);
      until_cycle[address].push_back(64'h7FFF_FFFF_FFFF_FFFF);
      while (value[address].size() > 64) begin
        void'(value[address].pop_front());
        void'(from_cycle[address].pop_front());
        void'(until_cycle[address].pop_front());
      end
    endfunction

    function bit known(int address);
      return value.exists(address);
    endfunction

    // Drops the changes visible from cycle t on, so that they can be placed
    // again after a late write
    function void rewind(int address, longint t);
      int last;
      if (!value.exists(address)) return;
      while (value[address].size() > 1 && from_cycle[address][value[address].size() - 1] >= t) begin
        void'(value[address].pop_back());
        void'(from_cycle[address].pop_back());
        void'(until_cycle[address].pop_back());
      end
      last = value[address].size() - 1;
      if (last >= 0) until_cycle[address][last] = 64'h7FFF_FFFF_FFFF_FFFF;
    endfunction

    // First cycle the current value may show in
    function longint since(int address);
      if (!value.exists(address) || value[address].size() == 0) return 0;
      return from_cycle[address][value[address].size() - 1];
    endfunction

    function int current(int address);
      if (!value.exists(address) || value[address].size() == 0) return 0;
      return value[address][value[address].size() - 1];
    endfunction

    function bit held(int address, int v, longint lo, longint hi);
      if (!value.exists(address)) return 0;
      for (int i = 0; i < value[address].size(); i++)
        if (value[address][i] == v && from_cycle[address][i] <= hi && until_cycle[address][i] >= lo)
          return 1;
      return 0;
    endfunction
  endclass

  // =========================================================================
  // Drift tracking state
  // =========================================================================
  // One fired gap pulse under measurement, with the settings in force in G
  class ctc_gap_pulse;
    longint g;
    int     d;
    int     phase;
    int     target;
    int     capture;
    int     avg;
    int     threshold;
    bit     void_pulse;
    longint end_cycle;
    bit     found[];
    int     best[];
    int     entries[];
  endclass

  class ctc_drift;
    int      n_boards;
    int      n_ch;

    // Gap values latched at the enabling commit, and the orbit count
    bit      latched;
    bit [15:0] gap_mask;
    int      gap_fine[16];
    int      gap_coarse[16];
    int      gap_width;
    int      orbit_count;

    // Measurement, accumulators and waiting moves
    ctc_gap_pulse pulse;
    int      sum[];
    int      count[];
    bit      pending;
    longint  ready_cycle;
    longint  pending_g;
    bit      waiting_up[];
    bit      waiting_dn[];

    // Channels whose CH_CFG shadow took a write since the last accepted
    // commit, with the cycles of the last such write
    bit      written[];
    longint  written_lo[];
    longint  written_hi[];

    // Irregular strobes by crossing
    bit      strobe_at[longint];

    // Registers
    int      net[];
    int      sent_cnt;
    int      skip_cnt;
    int      void_cnt;
    int      rej_cnt;
    int      applied_cnt;
    int      refused_cnt;
    int      dropped_cnt;
    bit      move_refused;

    // Totals for the tests, never saturated or cleared
    int      fired;
    int      skipped_late;
    int      skipped_busy;
    int      skipped_waiting;
    int      voided;
    int      void_by_strobe;
    int      void_by_boundary;
    int      samples;
    int      rejected;
    int      decisions;
    int      moves_up;
    int      moves_dn;
    int      applied;
    int      refused;
    int      dropped;
    int      commit_meets;
    int      moves_at_boundaries;
    int      enables;
    int      tp_ignored_by_gap;
    int      cut_before_decision;
    int      skipped_hit_limit;
    int      avg_clears;

    // Counts that the model adds ahead of the cycle the block adds them in,
    // kept so that a clear in between leaves them standing
    longint  move_count_cycle;
    int      move_counts[3];
    bit      move_refused_step;
    longint  pulse_count_cycle;
    int      pulse_rejected;
    bit      pulse_void;
    int      clears_kept;
    longint  gap_busy_until;

    function new(int n_boards);
      this.n_boards = n_boards;
      n_ch = 16 * n_boards;
      sum        = new[n_ch];
      count      = new[n_ch];
      waiting_up = new[n_ch];
      waiting_dn = new[n_ch];
      written    = new[n_ch];
      written_lo = new[n_ch];
      written_hi = new[n_ch];
      net        = new[n_ch];
      reset();
    endfunction

    function void reset();
      latched     = 0;
      gap_mask    = 0;
      gap_width   = 0;
      orbit_count = 0;
      foreach (gap_fine[b]) begin
        gap_fine[b]   = 0;
        gap_coarse[b] = 0;
      end
      pulse   = null;
      pending = 0;
      gap_busy_until = -1;
      move_count_cycle  = -1000;
      pulse_count_cycle = -1000;
      for (int c = 0; c < n_ch; c++) begin
        sum[c]        = 0;
        count[c]      = 0;
        waiting_up[c] = 0;
        waiting_dn[c] = 0;
        written[c]    = 0;
        written_lo[c] = -1000;
        written_hi[c] = -1000;
        net[c]        = 0;
      end
      strobe_at.delete();
      sent_cnt     = 0;
      skip_cnt     = 0;
      void_cnt     = 0;
      rej_cnt      = 0;
      applied_cnt  = 0;
      refused_cnt  = 0;
      dropped_cnt  = 0;
      move_refused = 0;
    endfunction

    function bit masked(int c);
      return gap_mask[c / 16];
    endfunction
  endclass

  // =========================================================================
  // Noise monitor state
  // =========================================================================
  // One ended interval, with its final counts
  class ctc_noise_interval;
    int     number;
    longint start_xing;
    longint end_xing;
    longint end_cycle;
    int     boundaries;
    int     ended_by;
    bit     cut;
    bit     bank_taken;
    bit     decided;
    int     counts[];
  endclass

  // One mask decision; apply_xing is -1 while it waits
  class ctc_noise_decision;
    int     interval;
    longint end_xing;
    longint end_cycle;
    longint apply_xing;
    longint apply_cycle;
    int     room;
    int     noisy[$];
    int     masked[$];
    int     flagged[$];
    bit     shown;
  endclass

  // One change of the monitor's registers, made in cycle `cycle`. A clear
  // acts first among the changes of its cycle, so they still count.
  class ctc_noise_change;
    longint cycle;
    int     field;
    int     value;
    bit [MAX_CH-1:0] bits;
    ctc_noise_interval rec;

    function longint shown_from();
      return cycle + 1;
    endfunction

    // Last cycle the value before the change may still be read. The clear
    // keeps the tolerance of the other counters' clears.
    function longint old_until();
      return (field == NOISE_F_CLEAR) ? cycle + 2 : cycle;
    endfunction

    function bit precedes(ctc_noise_change other);
      if (cycle != other.cycle) return cycle < other.cycle;
      return field == NOISE_F_CLEAR && other.field != NOISE_F_CLEAR;
    endfunction
  endclass

  // The monitor's registers as the block shows them
  class ctc_noise_shown;
    bit      valid;
    bit      bank_cut;
    bit      limit_hit;
    bit      waiting;
    int      bank_num;
    int      interval;
    int      skip_cnt;
    int      cut_cnt;
    int      mask_cnt;
    int      flag_cnt;
    bit [MAX_CH-1:0] flagged;
    ctc_noise_interval bank;

    function ctc_noise_shown copy();
      copy = new();
      copy.valid     = valid;
      copy.bank_cut  = bank_cut;
      copy.limit_hit = limit_hit;
      copy.waiting   = waiting;
      copy.bank_num  = bank_num;
      copy.interval  = interval;
      copy.skip_cnt  = skip_cnt;
      copy.cut_cnt   = cut_cnt;
      copy.mask_cnt  = mask_cnt;
      copy.flag_cnt  = flag_cnt;
      copy.flagged   = flagged;
      copy.bank      = bank;
    endfunction

    function int add16(int a, int b);
      return (a + b > 65535) ? 65535 : a + b;
    endfunction

    function void apply(ctc_noise_change ch);
      case (ch.field)
        NOISE_F_CLEAR: begin
          skip_cnt  = 0;
          cut_cnt   = 0;
          mask_cnt  = 0;
          flag_cnt  = 0;
          limit_hit = 0;
          flagged   = '0;
        end
        NOISE_F_VALID:    valid    = ch.value;
        NOISE_F_BANK: begin
          bank     = ch.rec;
          bank_num = ch.rec.number;
          bank_cut = ch.rec.cut;
          valid    = 1;
        end
        NOISE_F_INTERVAL: interval = ch.value;
        NOISE_F_WAITING:  waiting  = ch.value;
        NOISE_F_SKIP:     skip_cnt = add16(skip_cnt, ch.value);
        NOISE_F_CUT:      cut_cnt  = add16(cut_cnt, ch.value);
        NOISE_F_MASK:     mask_cnt = add16(mask_cnt, ch.value);
        NOISE_F_FLAGS: begin
          flagged  |= ch.bits;
          flag_cnt  = add16(flag_cnt, ch.value);
          if (ch.value > 0) limit_hit = 1;
        end
        default: ;
      endcase
    endfunction

    function bit [15:0] status();
      return {12'd0, waiting, limit_hit, bank_cut, valid};
    endfunction

    function int count(int c);
      if (!valid || bank == null || c >= bank.counts.size()) return 0;
      return bank.counts[c];
    endfunction
  endclass

  class ctc_noise;
    int      n_ch;

    // Counting on the raw samples
    int      count[];
    bit      last[];
    int      edges_counted[];
    bit [BINS-1:0] carry_vec[];
    int      carry_first;
    longint  last_busy0;
    longint  quiet_xings;

    // Interval in progress and the values it latched at its start
    bit      started;
    int      interval;
    longint  start_xing;
    int      boundaries;
    ctc_settings latched;

    // Readable bank
    int      bank[];
    bit      bank_valid;
    bit      bank_cut;
    int      bank_num;
    longint  release_cycle;

    // AUTO_MASK, its versions by first crossing, and the clear requests
    // with the cycles they completed in
    bit [MAX_CH-1:0] auto_mask;
    bit [MAX_CH-1:0] pending_clear;
    bit [MAX_CH-1:0] mask_version[$];
    longint  mask_from[$];
    bit [MAX_CH-1:0] clear_bits[$];
    longint  clear_lo[$];
    longint  clear_hi[$];
    longint  last_boundary_cycle;

    // Registers
    bit [MAX_CH-1:0] flagged;
    int      skip_cnt;
    int      cut_cnt;
    int      mask_cnt;
    int      flag_cnt;
    bit      limit_hit;

    // Register changes in cycle order, on top of the values shown before
    // the oldest of them
    ctc_noise_change changes[$];
    ctc_noise_shown  shown_base;

    // Decisions and logs
    ctc_noise_decision waiting;
    ctc_noise_interval intervals[$];
    ctc_noise_decision decisions[$];
    int      cover_log[$];

    function new(int n_ch);
      this.n_ch = n_ch;
      count         = new[n_ch];
      last          = new[n_ch];
      edges_counted = new[n_ch];
      carry_vec     = new[n_ch];
      bank          = new[n_ch];
      reset();
    endfunction

    function void reset();
      foreach (count[c]) begin
        count[c]         = 0;
        last[c]          = 0;
        edges_counted[c] = 0;
        carry_vec[c]     = '0;
        bank[c]          = 0;
      end
      carry_first   = -1;
      last_busy0    = -1000;
      quiet_xings   = 0;
      started       = 0;
      interval      = 0;
      start_xing    = 0;
      boundaries    = 0;
      latched       = null;
      bank_valid    = 0;
      bank_cut      = 0;
      bank_num      = 0;
      release_cycle = -1000;
      auto_mask     = '0;
      pending_clear = '0;
      mask_version.delete();
      mask_from.delete();
      mask_version.push_back('0);
      mask_from.push_back(0);
      clear_bits.delete();
      clear_lo.delete();
      clear_hi.delete();
      last_boundary_cycle = -1000;
      flagged       = '0;
      skip_cnt      = 0;
      cut_cnt       = 0;
      mask_cnt      = 0;
      flag_cnt      = 0;
      limit_hit     = 0;
      changes.delete();
      shown_base = new();
      waiting       = null;
      intervals.delete();
      decisions.delete();
      cover_log.delete();
    endfunction

    // AUTO_MASK in force for the words of crossing x
    function bit [MAX_CH-1:0] mask_at(longint x);
      for (int i = mask_version.size() - 1; i > 0; i--)
        if (mask_from[i] <= x) return mask_version[i];
      return mask_version[0];
    endfunction

    function void add_version(longint x, bit [MAX_CH-1:0] value);
      mask_version.push_back(value);
      mask_from.push_back(x);
      while (mask_version.size() > 16) begin
        void'(mask_version.pop_front());
        void'(mask_from.pop_front());
      end
    endfunction

    // Edges of words first to stop - 1 of one channel's crossing
    function void count_words(int c, bit [BINS-1:0] raw, int first, int stop, bit quiet);
      int  e;
      bit  prev;
      if (raw == 0) begin
        if (first < stop) last[c] = 0;
        return;
      end
      e    = 0;
      prev = last[c];
      for (int i = 4 * first; i < 4 * stop; i++) begin
        if (raw[i] && !prev) e++;
        prev = raw[i];
      end
      last[c] = prev;
      if (e == 0) return;
      edges_counted[c] += e;
      if (quiet) count[c] = (count[c] + e > 65535) ? 65535 : count[c] + e;
    endfunction

    function int mask_bits(int n);
      int total;
      total = 0;
      for (int c = 0; c < n; c++) total += auto_mask[c];
      return total;
    endfunction

    // Places a change in cycle order; changes long past fold into the base
    function void add_change(ctc_noise_change ch);
      int i;
      i = changes.size();
      while (i > 0 && ch.precedes(changes[i - 1])) i--;
      changes.insert(i, ch);
      while (changes.size() > 0 && changes[0].cycle < ch.cycle - NOISE_KEEP_CYCLES) begin
        shown_base.apply(changes[0]);
        void'(changes.pop_front());
      end
    endfunction

    function ctc_noise_change change(longint cycle, int field, int value = 0);
      change = new();
      change.cycle = cycle;
      change.field = field;
      change.value = value;
      add_change(change);
    endfunction

    // Values shown once every change so far has been made
    function ctc_noise_shown shown_last();
      shown_last = shown_base.copy();
      foreach (changes[i]) shown_last.apply(changes[i]);
    endfunction
  endclass

  // =========================================================================
  // Record intake and descriptor queue
  // =========================================================================
  // Refused L1As that wait in the run queue as one entry: the decision
  // that opened it, the cycle it left, its L1As and how many of them keep
  // their L1ID, and the events of those L1As
  class ctc_refused_run;
    longint   opened;
    longint   left;
    bit       follow_on;
    bit       entered;
    int       count;
    int       keep;
    bit       l1id_na;
    int       next_l1id;
    ctc_event events[$];
  endclass

  // A request from its release to its enqueue cycle: the level-1 reads it
  // issues (T-1, window, T+1), the window records taken, and its slot
  // decision
  typedef struct {
    longint   key;
    int       kind;
    longint   release_xing;
    longint   arrival;
    longint   arrive;
    bit       late;
    int       reads_before;
    int       reads_window;
    int       reads_after;
    int       issued;
    int       taken;
    longint   decided;
    longint   enqueue;
    longint   last_take;
    bit       lost;
    bit       refused;
    longint   trig;
    ctc_event ev;
    ctc_refused_run run;
  } ctc_request;

  // One choice of the packer: its cycle, the kind of unit, and whether it
  // took a descriptor (every unit but a run's later event that takes none)
  typedef struct {
    longint cycle;
    bit     packet;
    bit     takes;
    bit     other_waiting;
    bit     other_takes;
  } ctc_choice;

  // A window read waiting for the derandomizer to take its record
  typedef struct {
    longint key;
    longint issue;
    longint offer;
    longint take;
  } ctc_window_read;

  // A descriptor entry, with the ordinal of its first event since reset,
  // and of its first event without an L1ID when L1ID_NA splits it
  typedef struct {
    longint enqueue;
    longint first;
    longint split;
    bit     run;
    int     run_next;
    bit     l1id_na;
  } ctc_descriptor;

  // =========================================================================
  // Redundant inputs
  // =========================================================================
  // One crossing's failover step: the state in force in the crossing, what
  // the step found and decided, and the state in force from the next one
  typedef struct {
    longint    xing;
    longint    cycle;
    int        kind[2];
    bit [10:0] data[2];
    int        choice;
    bit        used;
    bit        used_b;
    bit        used_corr;
    bit [10:0] used_data;
    bit        none_dbe;
    bit        subst;
    bit        mismatch;
    bit        agree;
    bit        offset_set;
    bit        active;
    bit        up[2];
    bit        trusted;
    bit        offset;
    int        clean_run[2];
    int        bad_run[2];
    bit        failover_en;
    bit        primary;
    int        limit;
    bit        commit;
    bit        commit_moved;
    bit        commit_refused;
    bit        switch_blocked;
    bit        switched;
    bit        next_active;
    bit        next_up[2];
    bit        next_trusted;
    bit        next_offset;
  } ctc_fo_step;

  // A change of the active input, in force from the crossing after xing
  typedef struct {
    longint xing;
    longint cycle;
    bit     from_input;
    bit     to_input;
    bit     by_commit;
  } ctc_fo_change;

  // Counters that the failover step adds to, in register order, then the
  // two sticky flags that the step sets
  localparam int FR_A_MISS    = 0;
  localparam int FR_SWITCH    = 6;
  localparam int FR_SUBST     = 7;
  localparam int FR_MISMATCH  = 8;
  localparam int FR_FRAME_SBE = 9;
  localparam int FR_FRAME_DBE = 10;
  localparam int FR_WRITE_ERR = 11;
  localparam int FR_DBE_FLAG  = 12;
  localparam int FR_WERR_FLAG = 13;
  localparam int FR_COUNT     = 14;

  // Register values from the cycle seen on: after a step, or after a clear.
  // A clear orders before a step of the same cycle, whose events still count.
  typedef struct {
    longint    seen;
    longint    order;
    bit        clear;
    bit        inc[FR_COUNT];
    int        value[FR_COUNT];
    bit [15:0] status;
  } ctc_fo_regs;

  // =========================================================================
  // Model
  // =========================================================================
  class ctc_model;
    int         n_boards;
    int         n_ch;
    int         n_strips;
    ctc_config  cfg;
    longint     cycle0;
    longint     xing_cycle;

    // Time base
    bit         running;
    longint     xing;
    int         bcid_of[longint];
    int         bcid_next;
    bit         bc_locked;
    bit         orbit_err;
    int         orbit_err_cnt;
    int         evcnt;

    // BCRs released and not yet taken, by release crossing, with the lock
    // in force at release
    longint     bcr_release[$];
    bit         bcr_locked[$];

    // Frames and writes
    int         frame_sbe_cnt;
    int         frame_dbe_cnt;
    bit         frame_dbe;
    int         write_err_cnt;
    bit         write_err;
    int         write_count;
    bit [31:0]  write_shift;

    // Failover state in force for the next crossing, and its counters
    bit         fo_active;
    bit         fo_up[2];
    int         fo_clean_run[2];
    int         fo_bad_run[2];
    bit         fo_trusted;
    bit         fo_offset;
    bit         fo_prev_valid[2];
    bit [10:0]  fo_prev_data[2];
    int         fo_miss_cnt[2];
    int         fo_sbe_cnt[2];
    int         fo_dbe_cnt[2];
    int         fo_switch_cnt;
    int         fo_subst_cnt;
    int         fo_mismatch_cnt;

    // Failover logs since reset, and the register values with the cycles
    // they show from
    ctc_fo_step   fo_steps[$];
    ctc_fo_change fo_changes[$];
    longint       fo_subst_xing[$];
    longint       fo_mismatch_xing[$];
    int           fo_choice_total[5];
    ctc_fo_regs   fo_regs[$];
    bit           step_inc[FR_COUNT];

    // Command release queues
    ctc_l1a     cmd_queue[CMD_TYPES][$];
    longint     last_release[CMD_TYPES];

    // Channels and records
    ctc_channel channel[];
    ctc_record  record[longint];
    bit         overflow_of[longint];
    int         drop_cnt[16];
    int         hits_pushed;
    int         hits_merged;
    int         hits_dropped;
    bit         log_hits;
    ctc_hit_info hit_log[$];

    // Outputs
    ctc_primitive prim_queue[$];
    ctc_l1a       released[$];
    ctc_event     event_queue[$];
    int           busy_event_cnt;
    int           events_total;
    int           l1_sbe_cnt;
    int           l1_dbe_cnt;
    bit           run_lost;

    // Level-1 reads that found another crossing's entry
    int           l1_stale_cnt;

    // Strobes at a wrong phase: void records, channels whose hits in a
    // crossing are open, primitives left open, and the absolute bins whose
    // leading edges are open, with the dead-time chain of each channel
    bit           void_xing[longint];
    int           cut_len[longint];
    bit [MAX_CH-1:0] open_ch[longint];
    bit           open_prim[longint];
    longint       open_bin_lo[$];
    longint       open_bin_hi[$];
    longint       open_gap[$];
    int           open_gap_len[$];
    int           cut_from[longint];
    longint       open_chain[];

    // Time base errors and the scan monitor
    int           strobe_err_cnt;
    bit           strobe_err;
    ctc_scan      scan;

    // Test pulses: spans of absolute bins per board
    longint       tp_start[16][$];
    longint       tp_end[16][$];
    longint       tp_busy_until;
    longint       tp_busy_from;
    longint       tp_pulse_end;
    int           tp_ignored_cnt;

    // Strobes at a wrong phase by crossing, and the spans of absolute bins
    // in which m_tp_samples is left open by one in a busy window
    bit           wrong_phase_at[longint];
    longint       tp_open_lo[$];
    longint       tp_open_hi[$];
    bit           tp_ignored;
    int           tp_fired;

    // Event slots, the slots held by frames and the requests waiting for
    // their header 0, each counted from transfers two cycles old
    int           slots_used;
    longint       slot_change_cycle;
    longint       slot_free_cycle[$];
    int           frames_held;
    longint       frame_free_cycle[$];
    longint       requests_decided;
    longint       headers_counted;
    longint       header_count_cycle[$];

    // Record intake: requests by release, window reads, the buffer's write
    // cycles and the start cycle of every recent crossing
    ctc_request   intake[$];
    ctc_window_read window_reads[$];
    longint       write_cycles[$];
    longint       xing_start[longint];
    longint       last_accept;
    bit           read_refused;
    bit           refused_window;
    longint       loose_until;
    longint       last_enqueue;

    // Admission: the sticky REFUSED flag and the refusals by kind since reset
    bit           admit_refused;
    longint       refusals[3];
    longint       first_refusal;
    longint       last_refusal;
    int           request_queue_most;

    // Refused runs in the run queue, the newest one while no admitted
    // request follows it, and the most refused requests and runs held
    ctc_refused_run refused_runs[$];
    ctc_refused_run tail_run;
    int           refused_queue_most;
    int           run_queue_most;
    int           follow_on_most;
    int           refused_run_most;
    int           refused_runs_high;

    // Start, phase 1 and phase 8 cycles of recent crossings for the slot
    // decisions
    longint       due_start[longint];
    longint       due_phase1[longint];
    longint       due_phase8[longint];

    // Descriptor entries in use or not yet known to be taken, the first
    // trailer offer of every event since reset, and L1As demoted at the
    // last free entry
    ctc_descriptor     entries[$];
    longint       events_entered;
    longint       trailers_offered;
    longint       offer_cycle[longint];
    int           demoted;
    int           run_members;
    int           most_entries;

    // Streaming: the open frame, frames closed but not released, and
    // released requests waiting for their decision
    longint        frame_first;
    ctc_stream_req stream_closed[$];
    ctc_stream_req stream_released[$];
    int            frame_counter;
    int            stream_lost_cnt;
    bit            stream_lost;
    bit            lost_pending;
    longint        last_stream_xing;
    int            frames_total;
    int            frames_lost;
    int            lost_at_cap;
    int            lost_at_full;
    int            lost_at_limit;
    int            lost_refused;
    int            max_frames_held;
    int            stream_cover[$];
    longint        frames_closed;
    longint        stream_first_xing;
    longint        stream_last_xing;

    // Regional readout requests: the release queue, requests released and
    // waiting for their decision, packets expected in request order, the
    // pending flags and the buffers held, counted from transfers two cycles
    // old
    ctc_r3         r3_queue[$];
    longint        r3_last_release;
    ctc_r3         r3_released[$];
    ctc_event      packet_queue[$];
    int            r3_counter;
    bit            r3_floss_cond;
    bit            r3_pending_lost;
    bit            r3_pending_floss;
    int            r3_mask_err_cnt;
    bit            r3_mask_err;
    int            r3_lost_cnt;
    bit            r3_lost;
    int            r3_held;
    longint        r3_free_cycle[$];
    longint        r3_change_cycle;
    longint        r3_numbered;
    longint        r3_taken;
    longint        r3_lost_since_reset;
    longint        r3_accepted;
    longint        r3_lost_total;
    longint        r3_mask0_total;
    longint        r3_packets_total;
    int            r3_held_max;
    longint        r3_num_history_cycle[$];
    int            r3_num_history_value[$];
    longint        r3_lost_history_cycle[$];
    int            r3_lost_history_value[$];
    longint        r3_mask_history_cycle[$];
    int            r3_mask_history_value[$];

    // Packer choices: whether a boundary waits for a choice, whether the
    // unit before was a packet, the choices not yet seen on m_data, the
    // take cycle of every event or frame by ordinal and the first trailer
    // offer of the last event or frame
    bit            arb_open;
    bit            arb_last_packet;
    longint        arb_boundary;
    bit            arb_driven;
    ctc_choice     choices[$];
    longint        take_of[longint];
    longint        last_event_offer;

    // Values of moving counters with the cycle each was set
    longint        lost_history_cycle[$];
    int            lost_history_value[$];
    longint        number_history_cycle[$];
    int            number_history_value[$];

    // Drift tracking and the values its registers held
    ctc_drift      drift;
    ctc_history    history;

    // Noise monitor
    ctc_noise      noise;
    bit [MAX_CH-1:0] auto_mask_now;

    // I2C writes to static registers that complete after the next orbit
    // boundary's phase 0, applied once the model has stepped it
    bit [15:0]     held_address[$];
    bit [15:0]     held_data[$];
    longint        held_lo[$];
    longint        held_hi[$];

    // Problems the stimulus caused in an unspecified window
    string        warnings[$];

    function new(int n_boards);
      this.n_boards = n_boards;
      n_ch     = 16 * n_boards;
      n_strips = n_ch / 4;
      cfg      = new(n_boards);
      scan     = new(n_boards);
      drift    = new(n_boards);
      history  = new();
      noise    = new(16 * n_boards);
      channel  = new[n_ch];
      reset();
    endfunction

    // -----------------------------------------------------------------------
    // Reset
    // -----------------------------------------------------------------------
    function void reset();
      cfg.reset();
      running       = 0;
      xing          = 0;
      bcid_of.delete();
      bcid_next     = 0;
      bc_locked     = 0;
      bcr_release.delete();
      bcr_locked.delete();
      orbit_err     = 0;
      orbit_err_cnt = 0;
      evcnt         = 0;
      frame_sbe_cnt = 0;
      frame_dbe_cnt = 0;
      frame_dbe     = 0;
      write_err_cnt = 0;
      write_err     = 0;
      write_count   = 0;
      write_shift   = 0;
      fo_reset();
      for (int k = 0; k < CMD_TYPES; k++) begin
        cmd_queue[k].delete();
        last_release[k] = -1000;
      end
      foreach (channel[c]) channel[c] = new();
      record.delete();
      overflow_of.delete();
      foreach (drop_cnt[b]) drop_cnt[b] = 0;
      prim_queue.delete();
      released.delete();
      event_queue.delete();
      busy_event_cnt = 0;
      l1_sbe_cnt     = 0;
      l1_dbe_cnt     = 0;
      l1_stale_cnt   = 0;
      void_xing.delete();
      cut_len.delete();
      open_ch.delete();
      open_prim.delete();
      open_bin_lo.delete();
      open_bin_hi.delete();
      open_gap.delete();
      open_gap_len.delete();
      cut_from.delete();
      open_chain = new[n_ch];
      foreach (open_chain[c]) open_chain[c] = -1;
      run_lost       = 0;
      strobe_err_cnt = 0;
      strobe_err     = 0;
      scan.reset(xing_cycle);
      slots_used     = 0;
      slot_change_cycle = -SLOT_QUIET;
      slot_free_cycle.delete();
      frames_held    = 0;
      frame_free_cycle.delete();
      requests_decided = 0;
      headers_counted  = 0;
      header_count_cycle.delete();
      intake.delete();
      window_reads.delete();
      write_cycles.delete();
      xing_start.delete();
      last_accept      = -1000;
      read_refused     = 0;
      refused_window   = 0;
      loose_until      = -1;
      admit_refused    = 0;
      foreach (refusals[k]) refusals[k] = 0;
      first_refusal    = -1;
      last_refusal     = -1;
      request_queue_most = 0;
      refused_runs.delete();
      tail_run  = null;
      refused_queue_most = 0;
      run_queue_most   = 0;
      follow_on_most   = 0;
      refused_run_most = 0;
      refused_runs_high = 0;
      due_start.delete();
      due_phase1.delete();
      due_phase8.delete();
      last_enqueue     = -1;
      entries.delete();
      events_entered   = 0;
      trailers_offered = 0;
      offer_cycle.delete();
      frame_first      = -1;
      frames_closed    = 0;
      stream_first_xing = -1;
      stream_last_xing  = -1;
      stream_closed.delete();
      stream_released.delete();
      frame_counter    = 0;
      stream_lost_cnt  = 0;
      stream_lost      = 0;
      lost_pending     = 0;
      last_stream_xing = -1;
      lost_history_cycle.delete();
      lost_history_value.delete();
      number_history_cycle.delete();
      number_history_value.delete();
      note_history(lost_history_cycle, lost_history_value, xing_cycle, 0);
      note_history(number_history_cycle, number_history_value, xing_cycle, 0);
      r3_queue.delete();
      r3_last_release = -1000;
      r3_released.delete();
      packet_queue.delete();
      r3_counter       = 0;
      r3_floss_cond    = 0;
      r3_pending_lost  = 0;
      r3_pending_floss = 0;
      r3_mask_err_cnt  = 0;
      r3_mask_err      = 0;
      r3_lost_cnt      = 0;
      r3_lost          = 0;
      r3_held          = 0;
      r3_free_cycle.delete();
      r3_change_cycle  = -R3_QUIET;
      r3_numbered      = 0;
      r3_taken         = 0;
      r3_lost_since_reset = 0;
      r3_num_history_cycle.delete();
      r3_num_history_value.delete();
      r3_lost_history_cycle.delete();
      r3_lost_history_value.delete();
      r3_mask_history_cycle.delete();
      r3_mask_history_value.delete();
      note_history(r3_num_history_cycle, r3_num_history_value, xing_cycle, 0);
      note_history(r3_lost_history_cycle, r3_lost_history_value, xing_cycle, 0);
      note_history(r3_mask_history_cycle, r3_mask_history_value, xing_cycle, 0);
      arb_open         = 1;
      arb_last_packet  = 0;
      arb_boundary     = -1;
      choices.delete();
      take_of.delete();
      last_event_offer = -1;
      for (int b = 0; b < 16; b++) begin
        tp_start[b].delete();
        tp_end[b].delete();
      end
      tp_busy_until  = -1;
      tp_busy_from   = -1;
      tp_pulse_end   = -1;
      wrong_phase_at.delete();
      tp_open_lo.delete();
      tp_open_hi.delete();
      tp_ignored_cnt = 0;
      tp_ignored     = 0;
      drift.reset();
      history.clear();
      held_address.delete();
      held_data.delete();
      held_lo.delete();
      held_hi.delete();
      publish_drift(xing_cycle, xing_cycle);
      for (int c = 0; c < n_ch; c++) publish_channel(c, xing_cycle, xing_cycle);
      noise.reset();
      publish_noise_all(xing_cycle, xing_cycle);
    endfunction

    function int sat16(int v);
      return v > 65535 ? 65535 : v;
    endfunction

    function int bcid(longint x);
      if (x < 0 || !bcid_of.exists(x)) return 0;
      return bcid_of[x];
    endfunction

    // -----------------------------------------------------------------------
    // One crossing of the input stream: its 40-bit channel vectors and frame
    // -----------------------------------------------------------------------
    function void step_crossing(const ref bit [BINS-1:0] vec[], input bit frame_valid,
                                input bit [15:0] frame, input longint cycle, input bit b_valid = 0,
                                input bit [15:0] b_frame = 16'h0);
      ctc_settings s;
      if (!running) begin
        running = 1;
        xing    = 0;
        cycle0  = cycle;
      end else begin
        xing++;
      end
      xing_cycle = cycle;

      // Bunch counter, the end of a gap pulse's measurement, orbit boundary
      bcid_of[xing] = bcid_next;
      if (bcid_of.exists(xing - 1100)) bcid_of.delete(xing - 1100);
      if (drift.pulse != null && xing == drift.pulse.g + drift.pulse.d + 5) drift.pulse.end_cycle = cycle;
      if (drift.pulse != null && xing > drift.pulse.g + drift.pulse.d + 5) finish_pulse();
      noise_timed(cycle);
      if (bcid_of[xing] == 0) orbit_boundary(cycle);
      while (held_address.size() > 0)
        i2c_apply(held_address.pop_front(), held_data.pop_front(), held_lo.pop_front(), held_hi.pop_front());
      s = cfg.at(xing);
      noise_count(vec);
      auto_mask_now = noise.mask_at(xing);

      // Record close of crossing xing-3, then the words of this crossing
      close_record(xing - CLOSE_XINGS);
      for (int c = 0; c < n_ch; c++)
        process_channel(c, cut_from.exists(xing) ? vec[c] & ((40'd1 << cut_from[xing]) - 1) : vec[c], s);
      make_primitive(xing, s);

      // Frame decode, the gap pulse decided in phase 1, then releases
      decode_frame(frame_valid, frame, b_valid, b_frame, s);
      gap_decision(s, cycle);
      release_commands(s);
      stream_step(s);
      bcid_next = (bcid_of[xing] == BCID_LAST) ? 0 : bcid_of[xing] + 1;
      take_bcrs();
    endfunction

    // -----------------------------------------------------------------------
    // Edge extraction and deskew, one channel over the ten words of a crossing
    // -----------------------------------------------------------------------
    function void process_channel(int c, bit [BINS-1:0] raw, ctc_settings s);
      ctc_channel ch;
      bit [BINS-1:0] v;
      ch = channel[c];
      v  = (s.ch_mask(c) || auto_mask_now[c]) ? '0 : raw;
      if (v == 0 && !ch.last && ch.active == null) return;
      for (int k = 0; k < PHASES; k++) begin
        longint w;
        ctc_hit old_hit, new_hit;
        w = longint'(xing) * PHASES + k;
        old_hit = ch.active;
        new_hit = null;
        for (int i = 0; i < 4; i++) begin
          longint t;
          bit cur;
          ctc_hit current;
          t   = 4 * w + i;
          cur = v[4 * k + i];
          current = (new_hit != null) ? new_hit : old_hit;
          if (current != null && !current.trailing_seen && !cur && t > current.t0) begin
            current.trailing_seen = 1;
            current.te = t;
          end
          if (cur && !ch.last) begin
            bit open_edge;
            open_edge = (open_bin_lo.size() > 0) && edge_open(c, t, s.dead_time());
            if (new_hit != null) new_hit.double_flag = 1;
            else if (old_hit != null &&
                     (w == old_hit.start_word || (t > old_hit.t0 && t <= old_hit.t0 + old_hit.dead)))
              old_hit.double_flag = 1;
            else begin
              new_hit = new();
              new_hit.t0 = t;
              new_hit.start_word = w;
              new_hit.dead = s.dead_time();
              new_hit.trailing_seen = 0;
              new_hit.double_flag = 0;
            end
            if (open_edge) begin
              if (new_hit != null) new_hit.open = 1;
              else if (old_hit != null && old_hit.entry != null) mark_open(c, old_hit.entry.xing);
            end
          end
          ch.last = cur;
        end

        // Queue operations of this word: completion, then leading edge
        if (old_hit != null) begin
          if (hit_complete(old_hit, 4 * w + 3)) begin
            complete_hit(old_hit);
            ch.active = null;
          end else if (new_hit != null) begin
            warnings.push_back($sformatf("channel %0d word %0d: new hit while the old one is active", c, w));
          end
        end
        if (new_hit != null) begin
          push_hit(c, new_hit, s);
          ch.active = new_hit;
          if (hit_complete(new_hit, 4 * w + 3)) begin
            complete_hit(new_hit);
            ch.active = null;
          end
        end
      end
    endfunction

    function bit hit_complete(ctc_hit h, longint b);
      longint need;
      need = h.t0 + TOT_MAX;
      if (h.trailing_seen && h.te < need) need = h.te;
      return b >= need && b >= h.t0 + h.dead;
    endfunction

    function void complete_hit(ctc_hit h);
      int tot;
      tot = h.trailing_seen ? int'(h.te - h.t0) : TOT_MAX;
      if (tot > TOT_MAX) tot = TOT_MAX;
      if (h.entry != null) begin
        h.entry.tot = tot;
        h.entry.double_flag |= h.double_flag;
        h.entry.complete = 1;
      end
    endfunction

    function void push_hit(int c, ctc_hit h, ctc_settings s);
      int f, sum, carry;
      longint a;
      ctc_channel ch;
      ch    = channel[c];
      f     = int'(h.t0 - longint'(xing) * BINS);
      sum   = f + s.fine_off(c) + s.phase();
      carry = (sum >= 80) ? 2 : (sum >= 40) ? 1 : 0;
      a     = xing + s.coarse_off(c) + carry;
      if (h.open) mark_open(c, a);
      if (log_hits) begin
        ctc_hit_info info = new();
        info.carry   = carry;
        info.coarse  = s.coarse_off(c);
        info.outcome = 0;
        foreach (ch.queue[i]) if (ch.queue[i].xing == a) info.outcome = 1;
        if (info.outcome == 0 && ch.queue.size() >= PQ_DEPTH) info.outcome = 2;
        hit_log.push_back(info);
      end
      foreach (ch.queue[i]) begin
        if (ch.queue[i].xing == a) begin
          ch.queue[i].double_flag = 1;
          h.entry = null;
          hits_merged++;
          return;
        end
      end
      if (ch.queue.size() < PQ_DEPTH) begin
        ctc_entry e = new();
        e.xing = a;
        e.fine = sum - BINS * carry;
        e.tot = 0;
        e.double_flag = 0;
        e.complete = 0;
        ch.queue.push_back(e);
        h.entry = e;
        hits_pushed++;
      end else begin
        h.entry = null;
        overflow_of[a] = 1;
        if (drop_cnt[c / 16] < 65535) drop_cnt[c / 16]++;
        hits_dropped++;
      end
    endfunction

    // -----------------------------------------------------------------------
    // Record close and trigger primitive
    // -----------------------------------------------------------------------
    function void close_record(longint x);
      ctc_record r;
      if (x < 0) return;
      r = new(x);
      r.nodata = 0;
      r.bcid   = bcid(x);
      r.count  = 0;
      scan.begin_record(x, r.bcid, xing_cycle);
      for (int c = 0; c < n_ch; c++) begin
        ctc_channel ch;
        ch = channel[c];
        for (int i = 0; i < ch.queue.size(); i++) begin
          if (ch.queue[i].xing == x) begin
            if (!ch.queue[i].complete)
              warnings.push_back($sformatf("channel %0d: entry of crossing %0d closed before completion", c, x));
            r.map[c] = 1;
            if (!void_xing.exists(x)) scan.count_fine(c, ch.queue[i].fine);
            if (drift.pulse != null) drift_pop(c, x, ch.queue[i].fine);
            if (r.count < REC_SLOTS) begin
              r.slot_ch[r.count]     = c;
              r.slot_fine[r.count]   = ch.queue[i].fine;
              r.slot_tot[r.count]    = ch.queue[i].tot;
              r.slot_double[r.count] = ch.queue[i].double_flag;
            end
            r.count++;
            ch.queue.delete(i);
            i--;
          end else if (ch.queue[i].xing < x) begin
            warnings.push_back($sformatf("channel %0d: entry of crossing %0d left behind", c, ch.queue[i].xing));
            ch.queue.delete(i);
            i--;
          end
        end
      end
      // A record closed in a crossing cut short is written void
      if (void_xing.exists(x)) begin
        ctc_record empty;
        empty = new(x);
        empty.bcid = r.bcid;
        empty.nodata = 0;
        empty.count = 0;
        r = empty;
        overflow_of[x] = 1;
      end
      begin
        int hb;
        hb = cfg.at(x).hist_board();
        scan.count_bcid(r.bcid, (hb < n_boards) ? $countones(r.map[16 * hb +: 16]) : 0);
      end
      r.trunc    = r.count > REC_SLOTS;
      r.overflow = overflow_of.exists(x);
      if (r.overflow) overflow_of.delete(x);
      record[x] = r;
      if (record.exists(x - 1100)) record.delete(x - 1100);
    endfunction

    function bit [MAX_CH-1:0] trigger_map(longint x);
      bit [MAX_CH-1:0] m;
      m = '0;
      for (int c = 0; c < n_ch; c++)
        foreach (channel[c].queue[i])
          if (channel[c].queue[i].xing == x) m[c] = 1;
      return m;
    endfunction

    function void make_primitive(longint x, ctc_settings s);
      ctc_primitive p;
      bit [MAX_CH-1:0] m;
      m = trigger_map(x);
      p = road_find(m, s.road_width());
      p.xing = x;
      p.bcid = bcid(x);
      prim_queue.push_back(p);
    endfunction

    function ctc_primitive road_find(bit [MAX_CH-1:0] m, int w);
      ctc_primitive p;
      bit [3:0] match[64];
      bit fire[64];
      int n;
      p = new();
      p.count = 0; p.strip = 0; p.layers = 0; p.overflow = 0;
      for (int s = 0; s < n_strips; s++) begin
        int lo, hi;
        lo = (s - w < 0) ? 0 : s - w;
        hi = (s + w > n_strips - 1) ? n_strips - 1 : s + w;
        match[s] = 0;
        for (int l = 0; l < 4; l++)
          for (int k = lo; k <= hi; k++)
            if (m[l * n_strips + k]) match[s][l] = 1;
        fire[s] = $countones(match[s]) >= 3;
      end
      n = 0;
      for (int s = 0; s < n_strips; s++) begin
        if (fire[s] && (s == 0 || !fire[s - 1])) begin
          int e, s0;
          e = s;
          while (e + 1 < n_strips && fire[e + 1]) e++;
          s0 = s;
          while (s0 <= e) begin
            int len, cand;
            len = e - s0 + 1;
            if (len > 2 * w + 1) len = 2 * w + 1;
            cand = s0 + (len - 1) / 2;
            if (n < MAX_CAND) begin
              p.strip[6 * n +: 6]  = cand[5:0];
              p.layers[4 * n +: 4] = match[cand];
            end
            n++;
            s0 += len;
          end
        end
      end
      p.count    = (n > MAX_CAND) ? MAX_CAND : n;
      p.overflow = n > MAX_CAND;
      return p;
    endfunction

    // -----------------------------------------------------------------------
    // Fast commands
    // -----------------------------------------------------------------------
    function void break_write();
      if (write_count > 0) begin
        if (write_err_cnt < 65535) write_err_cnt++;
        write_err = 1;
        step_inc[FR_WRITE_ERR] = 1;
      end
      write_count = 0;
    endfunction

    // One crossing's frames on both inputs: the used frame chosen by the
    // failover step, then the write assembly and the commands of that frame
    function void decode_frame(bit a_valid, bit [15:0] a_frame, bit b_valid, bit [15:0] b_frame,
                               ctc_settings s);
      ctc_fo_step st;
      bit [10:0]  d;
      bit         write_done;
      bit [31:0]  write_word;
      bit         r3_frame;
      foreach (step_inc[k]) step_inc[k] = 0;
      write_done = 0;
      failover_step(a_valid, a_frame, b_valid, b_frame, s, st);
      d = st.used_data;
      r3_frame = st.used && d[FC_WR_FIRST] && !d[FC_WR_VALID];
      if (!st.used) r3_floss_cond = 1;
      if (st.used && st.used_corr) begin
        if (frame_sbe_cnt < 65535) frame_sbe_cnt++;
        step_inc[FR_FRAME_SBE] = 1;
      end
      if (st.none_dbe) begin
        if (frame_dbe_cnt < 65535) frame_dbe_cnt++;
        frame_dbe = 1;
        step_inc[FR_FRAME_DBE] = 1;
        step_inc[FR_DBE_FLAG]  = 1;
      end

      // Addressed write assembly
      if (!st.used) break_write();
      else if (d[FC_WR_VALID]) begin
        if (d[FC_WR_FIRST]) begin
          break_write();
          write_count = 1;
          write_shift = {28'd0, d[10:7]};
        end else if (write_count == 0) begin
          if (write_err_cnt < 65535) write_err_cnt++;
          write_err = 1;
          step_inc[FR_WRITE_ERR] = 1;
        end else begin
          write_shift = {write_shift[27:0], d[10:7]};
          write_count++;
        end
        if (write_count == 8) begin
          write_count = 0;
          write_done  = 1;
          write_word  = write_shift;
        end
      end else if (!r3_frame || d[10:7] == 0) begin
        break_write();
      end
      if (step_inc[FR_WRITE_ERR]) step_inc[FR_WERR_FLAG] = 1;

      // Commands stamped with their targets
      if (st.used)
        for (int k = 0; k < CMD_TYPES; k++) begin
          int bit_no;
          bit_no = (k == CMD_BCR) ? FC_BCR : (k == CMD_ECR) ? FC_ECR : (k == CMD_L1A) ? FC_L1A :
                   (k == CMD_TP) ? FC_TP : FC_CAL;
          if (d[bit_no]) begin
            ctc_l1a cmd = new();
            cmd.decode = xing;
            cmd.target = xing + s.cmd_delay(k);
            if (k == CMD_L1A) begin
              cmd.trig    = cmd.target - s.l1_latency();
              cmd.first   = cmd.trig - s.win_pre();
              cmd.win_len = s.win_len();
            end
            if (cmd_queue[k].size() >= 16)
              warnings.push_back($sformatf("crossing %0d: release queue %0d over 16", xing, k));
            cmd_queue[k].push_back(cmd);
          end
        end

      // Regional readout request, or a mask-0 frame that requests nothing
      if (r3_frame && d[10:7] == 0) begin
        r3_mask_err_cnt = sat16(r3_mask_err_cnt + 1);
        r3_mask_err     = 1;
        r3_change_cycle = xing_cycle;
        r3_mask0_total++;
        note_history(r3_mask_history_cycle, r3_mask_history_value, xing_cycle + 3, r3_mask_err_cnt);
      end else if (r3_frame) begin
        ctc_r3 q = new();
        q.decode = xing;
        q.target = xing + s.l1a_delay();
        q.trig   = q.target - s.r3_latency();
        q.mask   = d[10:7];
        q.floss  = r3_floss_cond;
        r3_floss_cond = 0;
        if (r3_queue.size() >= R3_QUEUE)
          warnings.push_back($sformatf("crossing %0d: R3 release queue over %0d", xing, R3_QUEUE));
        r3_queue.push_back(q);
        r3_accepted++;
      end

      // The step's counts show from (X,3); a write completes there too
      fo_log_regs(0, xing_cycle + 2);
      if (write_done) begin
        apply_write(write_word[31:16], write_word[15:0], xing_cycle + 3, xing_cycle + 3);
        cfg.fc_done[write_word[31:16]] = xing_cycle + 3;
        if (write_word[31:16] == A_CMD && write_word[CMD_BIT_COMMIT])
          cfg.arm_commit(xing_cycle, xing_cycle + PHASES - 1, 1, xing);
      end
    endfunction

    // -----------------------------------------------------------------------
    // Redundant inputs and failover
    // -----------------------------------------------------------------------
    function void fo_reset();
      fo_active       = 0;
      fo_trusted      = 0;
      fo_offset       = 0;
      fo_switch_cnt   = 0;
      fo_subst_cnt    = 0;
      fo_mismatch_cnt = 0;
      for (int i = 0; i < 2; i++) begin
        fo_up[i]         = 1;
        fo_clean_run[i]  = 0;
        fo_bad_run[i]    = 0;
        fo_prev_valid[i] = 0;
        fo_prev_data[i]  = '0;
        fo_miss_cnt[i]   = 0;
        fo_sbe_cnt[i]    = 0;
        fo_dbe_cnt[i]    = 0;
      end
      fo_steps.delete();
      fo_changes.delete();
      fo_subst_xing.delete();
      fo_mismatch_xing.delete();
      foreach (fo_choice_total[k]) fo_choice_total[k] = 0;
      foreach (step_inc[k]) step_inc[k] = 0;
      fo_regs.delete();
      fo_log_regs(1, xing_cycle);
    endfunction

    function bit [15:0] failover_status();
      return {10'd0, fo_offset, fo_trusted | fo_active, fo_trusted | !fo_active, fo_up[1], fo_up[0],
              fo_active};
    endfunction

    function int fo_sat_inc(int v);
      return (v < 65535) ? v + 1 : v;
    endfunction

    // The step of crossing xing on both inputs' sampled frames
    function void failover_step(bit a_valid, bit [15:0] a_frame, bit b_valid, bit [15:0] b_frame,
                                ctc_settings s, output ctc_fo_step st);
      bit        valid[2];
      bit [15:0] wire_frame[2];
      bit        usable[2];
      bit        standby;
      bit        standby_ok;
      bit        rule2;
      ctc_settings earlier;

      valid[0] = a_valid;
      valid[1] = b_valid;
      wire_frame[0] = a_frame;
      wire_frame[1] = b_frame;
      st.xing        = xing;
      st.cycle       = xing_cycle;
      st.active      = fo_active;
      st.trusted     = fo_trusted;
      st.offset      = fo_offset;
      st.failover_en = s.failover_en();
      st.primary     = s.fcmd_primary();
      st.limit       = s.failover_limit();
      for (int i = 0; i < 2; i++) begin
        bit [10:0] d;
        st.up[i] = fo_up[i];
        if (!valid[i]) begin
          st.kind[i] = FRAME_MISSING;
          st.data[i] = '0;
        end else begin
          st.kind[i] = ctc_frame_code::decode(wire_frame[i], d);
          st.data[i] = d;
        end
        usable[i] = (st.kind[i] == FRAME_CLEAN || st.kind[i] == FRAME_CORR);
      end

      // Frame choice with the state in force
      standby    = !fo_active;
      standby_ok = fo_up[standby] && fo_trusted;
      if (st.kind[fo_active] == FRAME_CLEAN) st.choice = CHOICE_CLEAN_ACTIVE;
      else if (standby_ok && st.kind[standby] == FRAME_CLEAN) st.choice = CHOICE_CLEAN_STANDBY;
      else if (st.kind[fo_active] == FRAME_CORR) st.choice = CHOICE_CORR_ACTIVE;
      else if (standby_ok && st.kind[standby] == FRAME_CORR) st.choice = CHOICE_CORR_STANDBY;
      else st.choice = CHOICE_NONE;
      st.used = (st.choice != CHOICE_NONE);
      if (st.used) begin
        st.used_b    = (st.choice == CHOICE_CLEAN_STANDBY || st.choice == CHOICE_CORR_STANDBY) ? standby :
                       fo_active;
        st.used_corr = (st.choice == CHOICE_CORR_ACTIVE || st.choice == CHOICE_CORR_STANDBY);
        st.used_data = st.data[st.used_b];
        st.subst     = (st.used_b == standby);
      end
      st.none_dbe = !st.used && (st.kind[0] == FRAME_DOUBLE || st.kind[1] == FRAME_DOUBLE);
      fo_choice_total[st.choice]++;

      // Counters of each input, substitution
      for (int i = 0; i < 2; i++) begin
        if (st.kind[i] == FRAME_MISSING) begin
          fo_miss_cnt[i] = fo_sat_inc(fo_miss_cnt[i]);
          step_inc[FR_A_MISS + 3 * i] = 1;
        end
        if (st.kind[i] == FRAME_CORR) begin
          fo_sbe_cnt[i] = fo_sat_inc(fo_sbe_cnt[i]);
          step_inc[FR_A_MISS + 3 * i + 1] = 1;
        end
        if (st.kind[i] == FRAME_DOUBLE) begin
          fo_dbe_cnt[i] = fo_sat_inc(fo_dbe_cnt[i]);
          step_inc[FR_A_MISS + 3 * i + 2] = 1;
        end
      end
      if (st.subst) begin
        fo_subst_cnt = fo_sat_inc(fo_subst_cnt);
        step_inc[FR_SUBST] = 1;
        fo_subst_xing.push_back(xing);
      end

      // Agreement and trust, on the PREV of the previous crossing
      if (usable[0] && usable[1] && st.data[0] != st.data[1]) begin
        st.mismatch = 1;
        fo_mismatch_cnt = fo_sat_inc(fo_mismatch_cnt);
        step_inc[FR_MISMATCH] = 1;
        fo_mismatch_xing.push_back(xing);
        fo_trusted = 0;
        for (int i = 0; i < 2; i++)
          if (st.data[i] != 0 && fo_prev_valid[1 - i] && fo_prev_data[1 - i] == st.data[i]) st.offset_set = 1;
        if (st.offset_set) fo_offset = 1;
      end else if (st.kind[0] == FRAME_CLEAN && st.kind[1] == FRAME_CLEAN && st.data[0] == st.data[1] &&
                   st.data[0] != 0 && fo_prev_valid[0] && fo_prev_valid[1] &&
                   fo_prev_data[0] != st.data[0] && fo_prev_data[1] != st.data[0]) begin
        st.agree   = 1;
        fo_trusted = 1;
        fo_offset  = 0;
      end
      for (int i = 0; i < 2; i++) begin
        fo_prev_valid[i] = usable[i];
        fo_prev_data[i]  = usable[i] ? st.data[i] : 11'd0;
      end

      // Health, with the limit in force
      for (int i = 0; i < 2; i++) begin
        if (st.kind[i] == FRAME_CLEAN) begin
          fo_bad_run[i] = 0;
          if (fo_clean_run[i] < RUN_MAX) fo_clean_run[i]++;
          if (fo_clean_run[i] >= st.limit) fo_up[i] = 1;
        end else begin
          fo_clean_run[i] = 0;
          if (fo_bad_run[i] < RUN_MAX) fo_bad_run[i]++;
          if (fo_bad_run[i] >= st.limit) fo_up[i] = 0;
        end
        st.clean_run[i] = fo_clean_run[i];
        st.bad_run[i]   = fo_bad_run[i];
      end

      // Active input: a commit that changed the primary or cleared the
      // enable wins over a switch in its boundary step. The switch reads
      // UP and OFFSET as updated by this step, so a step that sets OFFSET
      // never switches and an agreeing step can.
      earlier = cfg.at(xing - 1);
      st.commit = (xing > 0) && (earlier.fcmd_primary() != st.primary || (earlier.failover_en() && !st.failover_en));
      rule2 = st.failover_en && !fo_up[fo_active] && fo_up[!fo_active] && !fo_offset;
      if (st.commit) begin
        if (st.primary != fo_active) begin
          if (fo_up[st.primary]) st.commit_moved = 1;
          else st.commit_refused = 1;
        end
        st.switch_blocked = rule2;
      end else if (rule2) begin
        st.switched = 1;
      end
      if (st.commit_moved || st.switched) begin
        ctc_fo_change change;
        change.xing       = xing;
        change.cycle      = xing_cycle;
        change.from_input = fo_active;
        change.to_input   = !fo_active;
        change.by_commit  = st.commit_moved;
        fo_changes.push_back(change);
        fo_active     = !fo_active;
        fo_switch_cnt = fo_sat_inc(fo_switch_cnt);
        step_inc[FR_SWITCH] = 1;
        for (int i = 0; i < 2; i++) begin
          fo_clean_run[i] = 0;
          fo_bad_run[i]   = 0;
        end
      end
      st.next_active  = fo_active;
      st.next_up[0]   = fo_up[0];
      st.next_up[1]   = fo_up[1];
      st.next_trusted = fo_trusted;
      st.next_offset  = fo_offset;
      fo_steps.push_back(st);
      while (fo_steps.size() > FO_STEPS_KEPT) void'(fo_steps.pop_front());
    endfunction

    function bit fo_step_at(longint x, output ctc_fo_step step);
      int first;
      if (fo_steps.size() == 0) return 0;
      first = int'(x - fo_steps[0].xing);
      if (first < 0 || first >= fo_steps.size()) return 0;
      if (fo_steps[first].xing != x) begin
        foreach (fo_steps[i])
          if (fo_steps[i].xing == x) begin
            step = fo_steps[i];
            return 1;
          end
        return 0;
      end
      step = fo_steps[first];
      return 1;
    endfunction

    // -----------------------------------------------------------------------
    // Failover register values and the cycles they show from
    // -----------------------------------------------------------------------
    // The counters that the step adds to, in the FR_ order
    function void fo_current(output int value[FR_COUNT]);
      for (int i = 0; i < 2; i++) begin
        value[FR_A_MISS + 3 * i]     = fo_miss_cnt[i];
        value[FR_A_MISS + 3 * i + 1] = fo_sbe_cnt[i];
        value[FR_A_MISS + 3 * i + 2] = fo_dbe_cnt[i];
      end
      value[FR_SWITCH]    = fo_switch_cnt;
      value[FR_SUBST]     = fo_subst_cnt;
      value[FR_MISMATCH]  = fo_mismatch_cnt;
      value[FR_FRAME_SBE] = frame_sbe_cnt;
      value[FR_FRAME_DBE] = frame_dbe_cnt;
      value[FR_WRITE_ERR] = write_err_cnt;
      value[FR_DBE_FLAG]  = frame_dbe;
      value[FR_WERR_FLAG] = write_err;
    endfunction

    function void fo_restore(int value[FR_COUNT]);
      for (int i = 0; i < 2; i++) begin
        fo_miss_cnt[i] = value[FR_A_MISS + 3 * i];
        fo_sbe_cnt[i]  = value[FR_A_MISS + 3 * i + 1];
        fo_dbe_cnt[i]  = value[FR_A_MISS + 3 * i + 2];
      end
      fo_switch_cnt   = value[FR_SWITCH];
      fo_subst_cnt    = value[FR_SUBST];
      fo_mismatch_cnt = value[FR_MISMATCH];
      frame_sbe_cnt   = value[FR_FRAME_SBE];
      frame_dbe_cnt   = value[FR_FRAME_DBE];
      write_err_cnt   = value[FR_WRITE_ERR];
      frame_dbe       = value[FR_DBE_FLAG];
      write_err       = value[FR_WERR_FLAG];
    endfunction

    // A step's values (reset: 1), taken in cycle c and shown from c + 1
    function void fo_log_regs(bit at_reset, longint c);
      ctc_fo_regs r;
      r.seen   = at_reset ? c : c + 1;
      r.order  = 2 * c + 1;
      r.clear  = at_reset;
      r.status = failover_status();
      foreach (step_inc[k]) r.inc[k] = step_inc[k];
      fo_current(r.value);
      fo_regs.push_back(r);
      while (fo_regs.size() > FO_REG_KEPT) void'(fo_regs.pop_front());
    endfunction

    // CMD.CLEAR completed in the cycles lo to hi, which the model may hear of
    // after it has stepped later crossings. Steps from the clear's cycle on
    // still count, those before it are cleared.
    function void fo_clear(longint lo, longint hi);
      ctc_fo_regs r;
      longint c;
      int at;
      c  = hi;
      at = fo_regs.size();
      foreach (fo_regs[i])
        if (!fo_regs[i].clear && fo_regs[i].order >= 2 * lo && fo_regs[i].order < 2 * hi)
          warnings.push_back($sformatf("clear in cycles %0d to %0d around a failover step", lo, hi));
      while (at > 1 && fo_regs[at - 1].order >= 2 * c) at--;
      r.seen  = c + 1;
      r.order = 2 * c;
      r.clear = 1;
      r.status = fo_regs[at - 1].status;
      foreach (r.value[k]) r.value[k] = 0;
      foreach (r.inc[k]) r.inc[k] = 0;
      fo_regs.insert(at, r);
      for (int i = at + 1; i < fo_regs.size(); i++) begin
        if (fo_regs[i].clear) continue;
        for (int k = 0; k < FR_COUNT; k++) begin
          if (k == FR_DBE_FLAG || k == FR_WERR_FLAG)
            fo_regs[i].value[k] = fo_regs[i - 1].value[k] | fo_regs[i].inc[k];
          else
            fo_regs[i].value[k] = (fo_regs[i - 1].value[k] < 65535) ? fo_regs[i - 1].value[k] + fo_regs[i].inc[k] :
                                  65535;
        end
        if (fo_regs[i].seen < fo_regs[i - 1].seen) fo_regs[i].seen = fo_regs[i - 1].seen;
      end
      fo_restore(fo_regs[fo_regs.size() - 1].value);
    endfunction

    // Value of register address a in a log entry
    function int fo_reg_value(ctc_fo_regs r, bit [15:0] a);
      if (a == A_FAILOVER_STATUS) return r.status;
      if (a >= A_A_MISS_CNT && a <= A_MISMATCH_CNT) return r.value[a - A_A_MISS_CNT];
      if (a == A_FRAME_SBE_CNT) return r.value[FR_FRAME_SBE];
      if (a == A_FRAME_DBE_CNT) return r.value[FR_FRAME_DBE];
      return r.value[FR_WRITE_ERR];
    endfunction

    // Whether the register showed the value in some cycle from lo to hi,
    // with the value shown in hi
    function bit fo_reg_held(bit [15:0] a, int v, longint lo, longint hi, output int last);
      bit found;
      found = 0;
      last  = -1;
      for (int i = fo_regs.size() - 1; i >= 0; i--) begin
        longint shown_to;
        shown_to = (i + 1 < fo_regs.size()) ? fo_regs[i + 1].seen - 1 : hi;
        if (fo_regs[i].seen > hi) continue;
        if (last < 0) last = fo_reg_value(fo_regs[i], a);
        if (shown_to >= lo && shown_to >= fo_regs[i].seen && fo_reg_value(fo_regs[i], a) == v) found = 1;
        if (fo_regs[i].seen <= lo) break;
      end
      return found;
    endfunction

    // Cycle from which the register has shown its present value
    function longint fo_reg_since(bit [15:0] a);
      int v;
      if (fo_regs.size() == 0) return 0;
      v = fo_reg_value(fo_regs[fo_regs.size() - 1], a);
      for (int i = fo_regs.size() - 2; i >= 0; i--)
        if (fo_reg_value(fo_regs[i], a) != v) return fo_regs[i + 1].seen;
      return fo_regs[0].seen;
    endfunction

    // Register write from either source, completed in the cycles lo to hi;
    // commits are armed by the caller
    function void apply_write(bit [15:0] address, bit [15:0] data, longint lo, longint hi);
      if (address == A_CMD) begin
        if (data[CMD_BIT_CLEAR]) begin
          clear_counters();
          fo_clear(lo, hi);
          keep_drift_counts(lo, hi);
          publish_drift(lo, hi + 2);
        end
        if (data[CMD_BIT_CLEAR]) noise_clear(lo, hi);
        if (data[CMD_BIT_NOISE_RELEASE]) noise_release(lo, hi);
        scan.command(data, lo, hi, xing);
        return;
      end
      if (address >= A_AUTO_MASK && address < A_AUTO_MASK + 16) begin
        noise_clear_request(address - A_AUTO_MASK, data, lo, hi);
        return;
      end
      if (cfg.is_static(address)) begin
        bit taken;
        taken = cfg.write_static(address, data);
        cfg.note_write(lo, hi);
        if (taken && address >= A_CH_CFG && address < A_CH_CFG + n_ch) begin
          int c;
          c = address - A_CH_CFG;
          drift.written[c]    = 1;
          drift.written_lo[c] = lo;
          drift.written_hi[c] = hi;
          publish_channel(c, lo, hi);
        end
      end
    endfunction

    // I2C write completed in the cycles lo to hi. The model hears of it after
    // any fast-command write of the same cycle, which must still be applied
    // after it, so such a register keeps the fast-command value.
    function void i2c_write(bit [15:0] address, bit [15:0] data, longint lo, longint hi);
      if (running && cfg.is_static(address) && bcid_next == 0 && lo > xing_cycle + PHASES) begin
        held_address.push_back(address);
        held_data.push_back(data);
        held_lo.push_back(lo);
        held_hi.push_back(hi);
        return;
      end
      i2c_apply(address, data, lo, hi);
    endfunction

    function void i2c_apply(bit [15:0] address, bit [15:0] data, longint lo, longint hi);
      bit        superseded;
      bit [15:0] kept;
      superseded = 0;
      if (cfg.is_static(address) && cfg.fc_done.exists(address) && cfg.fc_done[address] >= lo) begin
        if (cfg.fc_done[address] < hi)
          cfg.warnings.push_back($sformatf("I2C and fast-command writes to %04h in an open order", address));
        superseded = 1;
        kept = cfg.shadow.value[address];
      end
      apply_write(address, data, lo, hi);
      if (superseded) cfg.shadow.value[address] = kept;
      if (address == A_CMD && data[CMD_BIT_COMMIT]) cfg.arm_commit(lo, hi, 0, xing);
    endfunction

    function void clear_counters();
      cfg.range_err_cnt = 0;
      cfg.range_err     = 0;
      cfg.commit_cnt    = 0;
      cfg.scrub_cnt     = 0;
      cfg.commit_refused     = 0;
      cfg.commit_refused_cnt = 0;
      frame_sbe_cnt     = 0;
      frame_dbe_cnt     = 0;
      frame_dbe         = 0;
      write_err_cnt     = 0;
      write_err         = 0;
      orbit_err_cnt     = 0;
      orbit_err         = 0;
      foreach (drop_cnt[b]) drop_cnt[b] = 0;
      l1_sbe_cnt        = 0;
      l1_dbe_cnt        = 0;
      l1_stale_cnt      = 0;
      run_lost          = 0;
      strobe_err_cnt    = 0;
      strobe_err        = 0;
      scan.clear_counters();
      busy_event_cnt    = 0;
      tp_ignored_cnt    = 0;
      tp_ignored        = 0;
      // The LOST flag that waits for the next frame stays
      stream_lost_cnt   = 0;
      stream_lost       = 0;
      note_history(lost_history_cycle, lost_history_value, xing_cycle, 0);
      // The pending R3 flags and the R3 counter stay
      r3_mask_err_cnt   = 0;
      r3_mask_err       = 0;
      r3_lost_cnt       = 0;
      r3_lost           = 0;
      admit_refused     = 0;
      r3_change_cycle   = xing_cycle;
      note_history(r3_lost_history_cycle, r3_lost_history_value, xing_cycle, 0);
      note_history(r3_mask_history_cycle, r3_mask_history_value, xing_cycle, 0);
      drift.sent_cnt     = 0;
      drift.skip_cnt     = 0;
      drift.void_cnt     = 0;
      drift.rej_cnt      = 0;
      drift.applied_cnt  = 0;
      drift.refused_cnt  = 0;
      drift.dropped_cnt  = 0;
      drift.move_refused = 0;
    endfunction

    // Types in their order within a release crossing, the R3 as -1
    function void release_commands(ctc_settings s);
      int order[CMD_TYPES + 1] = '{CMD_BCR, CMD_ECR, CMD_L1A, -1, CMD_TP, CMD_CAL};
      foreach (order[i]) begin
        ctc_l1a cmd;
        longint r;
        int     k;
        k = order[i];
        if (k < 0) begin
          release_r3();
          continue;
        end
        if (cmd_queue[k].size() == 0) continue;
        cmd = cmd_queue[k][0];
        r = cmd.target;
        if (last_release[k] + 1 > r) r = last_release[k] + 1;
        if (r > xing) continue;
        void'(cmd_queue[k].pop_front());
        last_release[k] = xing;
        cmd.release_xing = xing;
        case (k)
          CMD_BCR: begin
            bcr_release.push_back(xing);
            bcr_locked.push_back(bc_locked);
            bc_locked = 1;
          end
          CMD_ECR: evcnt = s.ecr_reset();
          CMD_TP, CMD_CAL: fire_pulses(k == CMD_CAL, s);
          CMD_L1A: begin
            cmd.l1id = evcnt;
            cmd.arrival = xing_cycle + L1A_ARRIVAL;
            evcnt = (evcnt + 1) % L1ID_MOD;
            released.push_back(cmd);
            add_request(REQ_L1A, xing, (cmd.first == cmd.trig), cmd.win_len,
                        (cmd.first + cmd.win_len - 1 == cmd.trig), cmd.trig);
            three_bunch(cmd.trig);
          end
          default: ;
        endcase
      end
    endfunction

    // Cycles of crossing x. The crossing that an extra strobe inserts ends
    // at the regular strobe after it.
    function int xing_cycles(longint x);
      if (cut_len.exists(x)) return cut_len[x];
      if (cut_len.exists(x - 1) && wrong_phase_at.exists(x) && wrong_phase_at.exists(x + 1))
        return PHASES - cut_len[x - 1];
      return PHASES;
    endfunction

    // A BCR released in crossing r makes 0 the first crossing that starts
    // after its release step, two cycles after (r, 0)
    function longint bcr_zero_xing(longint r);
      longint z;
      int     span;
      z    = r;
      span = 0;
      while (span <= 2) begin
        span += xing_cycles(z);
        z++;
      end
      return z;
    endfunction

    // BCRs that make the next crossing 0, checked against the BCID of the
    // crossing just stepped
    function void take_bcrs();
      while (bcr_release.size() > 0 && bcr_zero_xing(bcr_release[0]) <= xing + 1) begin
        if (bcr_zero_xing(bcr_release[0]) <= xing)
          warnings.push_back($sformatf("BCR of crossing %0d met a cut learned too late", bcr_release[0]));
        if (bcr_locked[0] && bcid_of[xing] != BCID_LAST) begin
          orbit_err = 1;
          if (orbit_err_cnt < 65535) orbit_err_cnt++;
        end
        bcid_next = 0;
        void'(bcr_release.pop_front());
        void'(bcr_locked.pop_front());
      end
    endfunction

    // An R3 takes its number at release and reads record T alone
    function void release_r3();
      ctc_r3  q;
      longint r;
      if (r3_queue.size() == 0) return;
      q = r3_queue[0];
      r = q.target;
      if (r3_last_release + 1 > r) r = r3_last_release + 1;
      if (r > xing) return;
      void'(r3_queue.pop_front());
      r3_last_release = xing;
      q.release_xing  = xing;
      q.arrival       = xing_cycle + L1A_ARRIVAL;
      q.number        = r3_counter;
      r3_counter      = (r3_counter + 1) % L1ID_MOD;
      r3_numbered++;
      r3_released.push_back(q);
      add_request(REQ_R3, xing, 0, 1, 0);
      // An R3 in every crossing moves the number 1,000 times in a long read
      note_history(r3_num_history_cycle, r3_num_history_value, xing_cycle, r3_counter, 8192);
    endfunction

    // Hits per board of records T-1, T and T+1; no-data and double-error
    // records count 0
    function void three_bunch(longint t, bit undo = 0);
      int counts[16][3];
      for (int g = 0; g < 16; g++) for (int k = 0; k < 3; k++) counts[g][k] = 0;
      for (int k = 0; k < 3; k++) begin
        longint x;
        x = t - 1 + k;
        if (x < 0 || !record.exists(x) || record[x].dbe) continue;
        for (int g = 0; g < n_boards; g++) counts[g][k] = $countones(record[x].map[16 * g +: 16]);
      end
      if (undo) scan.uncount_l1a(t, counts);
      else scan.count_l1a(t, counts);
    endfunction

    // -----------------------------------------------------------------------
    // Drift tracking
    // -----------------------------------------------------------------------
    // An irregular strobe (wrong phase or missing) at crossing x, as counted
    // in STROBE_ERR_CNT
    function void note_strobe_error(longint x, bit wrong_phase = 1);
      strobe_err_cnt = sat16(strobe_err_cnt + 1);
      strobe_err     = 1;
      drift.strobe_at[x] = 1;
      foreach (drift.strobe_at[k]) if (k < x - 200) drift.strobe_at.delete(k);
      if (!wrong_phase || wrong_phase_at.exists(x)) return;
      wrong_phase_at[x] = 1;
      foreach (wrong_phase_at[k]) if (k < x - 70000) wrong_phase_at.delete(k);
      if (x >= tp_busy_from && x <= tp_busy_until) open_tp(x);
    endfunction

    // The strobes of the pulse or burst whose busy window holds a strobe at
    // a wrong phase in crossing x are open from (x-1, 0) on. The block may
    // place them up to two crossings late, so the span reaches that far
    // past the pulse's last bin and its busy window.
    function void open_tp(longint x);
      longint hi;
      hi = BINS * (tp_busy_until + 1);
      if (tp_pulse_end > hi) hi = tp_pulse_end;
      tp_open_lo.push_back(BINS * (x - 1));
      tp_open_hi.push_back(hi + 2 * BINS);
    endfunction

    // A pulse or burst fired in this crossing whose busy window holds a
    // strobe at a wrong phase seen already
    function void open_tp_fired();
      foreach (wrong_phase_at[k])
        if (k >= tp_busy_from && k <= tp_busy_until) begin
          open_tp(k);
          return;
        end
    endfunction

    function bit tp_open(longint x, int k);
      longint lo;
      lo = BINS * x + 4 * k;
      foreach (tp_open_lo[i]) if (lo + 3 >= tp_open_lo[i] && lo < tp_open_hi[i]) return 1;
      return 0;
    endfunction

    // Orbit boundary of the current crossing: the commit, the enabling
    // commit's latch and the orbit count, then the waiting moves
    function void orbit_boundary(longint cycle);
      ctc_settings was, now;
      bit took, enabling;
      was  = cfg.at(xing - 1);
      took = cfg.boundary(xing, cycle);
      now  = cfg.at(xing);
      if (drift.pulse != null && xing >= drift.pulse.g + 1 && xing <= drift.pulse.g + drift.pulse.d + 5) begin
        if (!drift.pulse.void_pulse) drift.void_by_boundary++;
        drift.pulse.void_pulse = 1;
      end
      enabling = took && !was.drift_en() && now.drift_en();
      if (enabling) begin
        drift.latched   = 1;
        drift.gap_mask  = 16'(now.tp_mask());
        drift.gap_width = now.tp_width();
        for (int b = 0; b < 16; b++) begin
          drift.gap_fine[b]   = (b < n_boards) ? now.tp_fine(b) : 0;
          drift.gap_coarse[b] = (b < n_boards) ? now.tp_coarse(b) : 0;
        end
        drift.orbit_count = 0;
        for (int c = 0; c < n_ch; c++) begin
          drift.sum[c]   = 0;
          drift.count[c] = 0;
          drift.net[c]   = 0;
        end
        drift.enables++;
      end else begin
        drift.orbit_count++;
        if (drift.orbit_count >= now.drift_period()) drift.orbit_count = 0;
      end
      if (took && was.drift_avg() != now.drift_avg()) begin
        for (int c = 0; c < n_ch; c++) begin
          drift.sum[c]   = 0;
          drift.count[c] = 0;
        end
        drift.avg_clears++;
      end
      if (drift.pending && cycle >= drift.ready_cycle) apply_moves(took, cycle);
      noise_boundary(took, cycle);
      if (took) begin
        for (int c = 0; c < n_ch; c++) begin
          if (drift.written[c] && drift.written_hi[c] > cycle && drift.written_lo[c] <= cycle + 10)
            warnings.push_back($sformatf("CH_CFG[%0d] written at the commit boundary %0d", c, xing));
          drift.written[c] = 0;
        end
      end
      if (took || enabling) publish_drift(cycle, cycle + DRIFT_READY);
      if (took) for (int c = 0; c < n_ch; c++) publish_channel(c, cycle, cycle + DRIFT_READY);
    endfunction

    // Moves of the waiting pulse at boundary B, channel by channel
    function void apply_moves(bit took, longint cycle);
      ctc_settings base, moved;
      int n_dropped, n_refused, n_applied;
      base      = cfg.at(xing);
      moved     = null;
      n_dropped = 0;
      n_refused = 0;
      n_applied = 0;
      for (int c = 0; c < n_ch; c++) begin
        int step, total;
        bit [15:0] v;
        if (!drift.waiting_up[c] && !drift.waiting_dn[c]) continue;
        drift.moves_at_boundaries++;
        step = drift.waiting_up[c] ? 1 : -1;
        drift.waiting_up[c] = 0;
        drift.waiting_dn[c] = 0;

        // Software wins, and a shadow upset stays for the next commit
        if (drift.written[c] || cfg.parity_bad.exists(A_CH_CFG + c)) begin
          if (drift.written_hi[c] > cycle)
            warnings.push_back($sformatf("CH_CFG[%0d] written near the boundary %0d of its move", c, xing));
          n_dropped++;
          drift.dropped++;
          continue;
        end

        // Coarse limits
        v = base.get(A_CH_CFG + c);
        total = BINS * int'(v[11:8]) + int'(v[5:0]) + step;
        if (total < 0 || total > BINS * 16 - 1) begin
          n_refused++;
          drift.refused++;
          drift.move_refused = 1;
          continue;
        end

        // Applied to the active copies and the shadow, from crossing B
        if (moved == null) begin
          if (took) moved = cfg.version[cfg.version.size() - 1];
          else begin
            moved = base.copy();
            cfg.version.push_back(moved);
            cfg.version_from.push_back(xing);
            while (cfg.version.size() > 8) begin
              void'(cfg.version.pop_front());
              void'(cfg.version_from.pop_front());
            end
          end
        end
        v[11:8] = 4'(total / BINS);
        v[5:0]  = 6'(total % BINS);
        moved.value[A_CH_CFG + c]      = v;
        cfg.shadow.value[A_CH_CFG + c] = v;
        if (cfg.parity_bad.exists(A_CH_CFG + c)) cfg.parity_bad.delete(A_CH_CFG + c);
        drift.net[c] += step;
        if (drift.net[c] > NET_MAX) drift.net[c] = NET_MAX;
        if (drift.net[c] < -NET_MAX - 1) drift.net[c] = -NET_MAX - 1;
        n_applied++;
        drift.applied++;
        if (took) drift.commit_meets++;
        publish_channel(c, cycle + 2, cycle + 3);
      end
      drift.dropped_cnt = sat16(drift.dropped_cnt + n_dropped);
      drift.refused_cnt = sat16(drift.refused_cnt + n_refused);
      drift.applied_cnt = sat16(drift.applied_cnt + n_applied);
      drift.move_count_cycle  = cycle + MOVE_COUNT_DELAY;
      drift.move_counts       = '{n_applied, n_refused, n_dropped};
      drift.move_refused_step = n_refused > 0;
      drift.pending = 0;
      publish_drift(cycle + 2, cycle + 6);
    endfunction

    // Gap pulse due in this crossing, decided ahead of its release step
    function void gap_decision(ctc_settings s, longint cycle);
      ctc_gap_pulse p;
      if (!s.drift_en() || !drift.latched || drift.orbit_count != 0) return;
      if (bcid_of[xing] != s.gap_bcid()) return;
      if (cut_len.exists(xing) && cut_len[xing] < 2) begin
        drift.cut_before_decision++;
        return;
      end
      if (bcid_of[xing] + s.drift_xing() + 5 + DRIFT_PROC > BCID_LAST) begin
        drift.skip_cnt = sat16(drift.skip_cnt + 1);
        drift.skipped_late++;
      end else if (bcid_of[xing] + GAP_HIT_SPAN > BCID_LAST) begin
        drift.skip_cnt = sat16(drift.skip_cnt + 1);
        drift.skipped_hit_limit++;
      end else if (xing <= tp_busy_until) begin
        drift.skip_cnt = sat16(drift.skip_cnt + 1);
        drift.skipped_busy++;
      end else if (drift.pending) begin
        drift.skip_cnt = sat16(drift.skip_cnt + 1);
        drift.skipped_waiting++;
      end else begin
        drift.sent_cnt = sat16(drift.sent_cnt + 1);
        drift.fired++;
        tp_busy_until = xing + 10;
        tp_busy_from  = xing;
        tp_pulse_end  = -1;
        drift.gap_busy_until = tp_busy_until;
        for (int b = 0; b < n_boards; b++) begin
          longint start;
          if (!drift.gap_mask[b]) continue;
          start = BINS * (xing + 1 + drift.gap_coarse[b]) + drift.gap_fine[b];
          tp_start[b].push_back(start);
          tp_end[b].push_back(start + drift.gap_width);
          if (start + drift.gap_width > tp_pulse_end) tp_pulse_end = start + drift.gap_width;
        end
        open_tp_fired();
        if (drift.pulse != null) warnings.push_back($sformatf("gap pulse in %0d while another is measured", xing));
        p = new();
        p.g         = xing;
        p.d         = s.drift_xing();
        p.phase     = s.phase();
        p.target    = s.drift_target();
        p.capture   = s.drift_capture();
        p.avg       = s.drift_avg();
        p.threshold = s.drift_threshold();
        p.void_pulse = 0;
        p.end_cycle = cycle + PHASES * (p.d + 5);
        p.found   = new[n_ch];
        p.best    = new[n_ch];
        p.entries = new[n_ch];
        drift.pulse = p;
      end
      publish_drift(cycle + 2, cycle + 3);
    endfunction

    // An entry popped by the record close of crossing x
    function void drift_pop(int c, longint x, int fine);
      ctc_gap_pulse p;
      int e, mag, best_mag;
      p = drift.pulse;
      if (x < p.g + p.d - 1 || x > p.g + p.d + 2 || !drift.masked(c)) return;
      e = BINS * int'(x - p.g - p.d) + fine - p.phase - p.target;
      mag = (e < 0) ? -e : e;
      best_mag = (p.best[c] < 0) ? -p.best[c] : p.best[c];
      p.entries[c]++;
      if (!p.found[c] || mag < best_mag) begin
        p.found[c] = 1;
        p.best[c]  = e;
      end
    endfunction

    // Samples, rejections and decisions of a pulse after the close of G+D+2
    function void finish_pulse();
      ctc_gap_pulse p;
      int rejected, limit;
      bit any;
      p = drift.pulse;
      drift.pulse = null;
      for (longint x = p.g + p.d - STROBE_PRE; x <= p.g + p.d + 5; x++)
        if (drift.strobe_at.exists(x)) begin
          if (!p.void_pulse) drift.void_by_strobe++;
          p.void_pulse = 1;
        end
      drift.pulse_count_cycle = p.end_cycle + COUNT_DELAY - 1;
      drift.pulse_void        = p.void_pulse;
      drift.pulse_rejected    = 0;
      if (p.void_pulse) begin
        drift.void_cnt = sat16(drift.void_cnt + 1);
        drift.voided++;
        publish_drift(p.end_cycle + COUNT_DELAY, p.end_cycle + COUNT_DELAY + 1);
        return;
      end
      rejected = 0;
      any      = 0;
      limit    = p.threshold << p.avg;
      for (int c = 0; c < n_ch; c++) begin
        int mag;
        mag = 1000;
        if (!drift.masked(c)) continue;
        if (p.found[c]) begin
          mag = (p.best[c] < 0) ? -p.best[c] : p.best[c];
          if (mag <= p.capture) begin
            drift.sum[c] += p.best[c];
            drift.count[c]++;
            drift.samples++;
            rejected += p.entries[c] - 1;
          end else rejected += p.entries[c];
        end

        // Decided only in a pulse that gives the channel a sample
        if (p.found[c] && mag <= p.capture && drift.count[c] >= (1 << p.avg)) begin
          drift.decisions++;
          if (drift.sum[c] >= limit) begin
            drift.waiting_dn[c] = 1;
            drift.moves_dn++;
            any = 1;
          end else if (drift.sum[c] <= -limit) begin
            drift.waiting_up[c] = 1;
            drift.moves_up++;
            any = 1;
          end
          drift.sum[c]   = 0;
          drift.count[c] = 0;
        end
      end
      drift.rej_cnt = sat16(drift.rej_cnt + rejected);
      drift.rejected += rejected;
      drift.pulse_rejected = rejected;
      if (any) begin
        if (drift.pending) warnings.push_back($sformatf("moves of the gap pulse of %0d meet waiting moves", p.g));
        drift.pending     = 1;
        drift.pending_g   = p.g;
        drift.ready_cycle = p.end_cycle + DRIFT_READY;
      end
      publish_drift(p.end_cycle + COUNT_DELAY, p.end_cycle + COUNT_DELAY + 1);
    endfunction

    // A clear completed in the cycles lo to hi, before the cycle in which
    // the block adds counts that the model has already added
    function void keep_drift_counts(longint lo, longint hi);
      if (hi <= drift.move_count_cycle && lo > drift.move_count_cycle - MOVE_COUNT_DELAY) begin
        drift.applied_cnt  = drift.move_counts[0];
        drift.refused_cnt  = drift.move_counts[1];
        drift.dropped_cnt  = drift.move_counts[2];
        drift.move_refused = drift.move_refused_step;
        drift.clears_kept++;
      end else if (lo <= drift.move_count_cycle && hi > drift.move_count_cycle)
        warnings.push_back($sformatf("clear in cycles %0d to %0d around the move counts", lo, hi));
      if (hi <= drift.pulse_count_cycle && lo > drift.pulse_count_cycle - COUNT_DELAY) begin
        drift.rej_cnt  = drift.pulse_rejected;
        drift.void_cnt = drift.pulse_void;
        drift.clears_kept++;
      end else if (lo <= drift.pulse_count_cycle && hi > drift.pulse_count_cycle)
        warnings.push_back($sformatf("clear in cycles %0d to %0d around the pulse counts", lo, hi));
    endfunction

    // Register values for reads that may overlap a change
    function void publish_drift(longint lo, longint hi);
      history.set(A_DRIFT_STATUS, drift.move_refused, lo, hi);
      history.set(A_GAP_SENT_CNT, drift.sent_cnt, lo, hi);
      history.set(A_GAP_SKIP_CNT, drift.skip_cnt, lo, hi);
      history.set(A_GAP_VOID_CNT, drift.void_cnt, lo, hi);
      history.set(A_DRIFT_REJ_CNT, drift.rej_cnt, lo, hi);
      history.set(A_MOVE_APPL_CNT, drift.applied_cnt, lo, hi);
      history.set(A_MOVE_REF_CNT, drift.refused_cnt, lo, hi);
      history.set(A_MOVE_DROP_CNT, drift.dropped_cnt, lo, hi);
      for (int c = 0; c < n_ch; c++) history.set(A_DRIFT_NET + c, drift.net[c] & 16'hFFFF, lo, hi);
    endfunction

    function void publish_channel(int c, longint lo, longint hi);
      history.set(A_CH_CFG + c, cfg.shadow.get(A_CH_CFG + c), lo, hi);
      history.set(A_ACTIVE | (A_CH_CFG + c), cfg.at(xing).get(A_CH_CFG + c), lo, hi);
    endfunction

    // Whether a value read in the cycles lo to hi was held there; addresses
    // without a history fall back to the value now
    function bit drift_read_ok(bit [15:0] address, bit [15:0] value, longint lo, longint hi,
                               output bit [15:0] expected);
      if (history.known(address)) begin
        expected = 16'(history.current(address));
        return history.held(address, value, lo, hi);
      end
      if (!read_register(address, expected)) return 0;
      return value == expected;
    endfunction

    // -----------------------------------------------------------------------
    // Noise monitor
    // -----------------------------------------------------------------------
    function bit [MAX_CH-1:0] auto_mask_at(longint x);
      return noise.mask_at(x);
    endfunction

    function bit masked_at(int c, longint x);
      bit [MAX_CH-1:0] m;
      m = noise.mask_at(x);
      return cfg.at(x).ch_mask(c) || m[c];
    endfunction

    // Latches the settings of the interval starting in the current crossing
    function void noise_start(ctc_settings now);
      noise.started    = 1;
      noise.latched    = now;
      noise.start_xing = xing;
      noise.boundaries = 0;
      foreach (noise.count[c]) noise.count[c] = 0;
    endfunction

    function bit noise_quiet();
      int b;
      b = bcid_of[xing];
      if (b < noise.latched.noise_first() || b > noise.latched.noise_last()) return 0;
      return noise.last_busy0 < xing - NOISE_MARGIN;
    endfunction

    // Words of the current crossing. A crossing cut short by a strobe at a
    // wrong phase hands its later words to the inserted crossing, which the
    // env steps next with an empty vector.
    function void noise_count(const ref bit [BINS-1:0] vec[]);
      bit quiet;
      if (!noise.started) noise_start(cfg.at(xing));
      if (xing > tp_busy_from && xing <= tp_busy_until) noise.last_busy0 = xing;
      quiet = noise_quiet();
      if (quiet) noise.quiet_xings++;
      if (noise.carry_first >= 0) begin
        for (int c = 0; c < n_ch; c++) noise.count_words(c, noise.carry_vec[c], noise.carry_first, PHASES, quiet);
        noise.carry_first = -1;
        return;
      end
      if (cut_len.exists(xing) && cut_len[xing] < PHASES) begin
        for (int c = 0; c < n_ch; c++) begin
          noise.count_words(c, vec[c], 0, cut_len[xing], quiet);
          noise.carry_vec[c] = vec[c];
        end
        noise.carry_first = cut_len[xing];
        return;
      end
      for (int c = 0; c < n_ch; c++) noise.count_words(c, vec[c], 0, PHASES, quiet);
    endfunction

    // The flags, NOISE_FLAG_CNT, LIMIT_HIT and DECISION_WAITING read a
    // decision from (E,0) + 1,024, so they change in the cycle before
    function void noise_timed(longint cycle);
      ctc_noise_decision d;
      ctc_noise_change ch;
      d = noise.waiting;
      if (d == null || d.shown || d.end_cycle + NOISE_DECIDE - 1 >= cycle + PHASES) return;
      d.shown = 1;
      noise_flag(d);
      ch = noise.change(d.end_cycle + NOISE_DECIDE - 1, NOISE_F_FLAGS, d.flagged.size());
      foreach (d.flagged[i]) ch.bits[d.flagged[i]] = 1'b1;
      void'(noise.change(d.end_cycle + NOISE_DECIDE - 1, NOISE_F_WAITING, 1));
      publish_noise_changes(d.end_cycle + NOISE_DECIDE);
    endfunction

    function void noise_flag(ctc_noise_decision d);
      foreach (d.flagged[i]) noise.flagged[d.flagged[i]] = 1'b1;
      if (d.flagged.size() == 0) return;
      noise.flag_cnt  = sat16(noise.flag_cnt + d.flagged.size());
      noise.limit_hit = 1;
    endfunction

    // Orbit boundary B of the current crossing, after the commit's load:
    // AUTO_MASK update, then the end of the interval
    function void noise_boundary(bit took, longint cycle);
      ctc_settings now;
      ctc_noise_decision d;
      bit [MAX_CH-1:0] clears, fresh, next;
      bit length_end, commit_cut;
      now = cfg.at(xing);
      if (!noise.started) begin
        noise_start(now);
        noise.last_boundary_cycle = cycle;
        return;
      end

      // Clears completed at or before (B,0)
      clears = '0;
      noise.pending_clear = '0;
      for (int i = 0; i < noise.clear_lo.size(); ) begin
        if (noise.clear_lo[i] <= cycle) begin
          if (noise.clear_hi[i] > cycle)
            warnings.push_back($sformatf("AUTO_MASK clear around the boundary %0d", xing));
          clears |= noise.clear_bits[i];
          noise.clear_bits.delete(i);
          noise.clear_lo.delete(i);
          noise.clear_hi.delete(i);
        end else begin
          noise.pending_clear |= noise.clear_bits[i];
          i++;
        end
      end

      // New bits of a waiting decision whose boundary this is
      fresh = '0;
      d = noise.waiting;
      if (d != null && cycle >= d.end_cycle + NOISE_DECIDE) begin
        foreach (d.masked[i]) fresh[d.masked[i]] = 1'b1;
        d.apply_xing  = xing;
        d.apply_cycle = cycle;
        noise.waiting = null;
        noise.mask_cnt = sat16(noise.mask_cnt + d.masked.size());
        if (d.masked.size() > 0) void'(noise.change(cycle + NOISE_MASK_AT - 1, NOISE_F_MASK, d.masked.size()));
        void'(noise.change(cycle + NOISE_MASK_AT - 1, NOISE_F_WAITING, 0));
        publish_noise_changes(cycle + NOISE_MASK_AT);
      end

      // Clear first, then the new bits
      next = (noise.auto_mask & ~clears) | fresh;
      if ((clears & fresh) != 0) noise.cover_log.push_back(NOISE_COV_CLEAR_AND_SET);
      for (int c = 0; c < n_ch; c++) begin
        if (!noise.last[c] || next[c] == noise.auto_mask[c]) continue;
        noise.cover_log.push_back(next[c] ? NOISE_COV_MASK_MID_PULSE : NOISE_COV_UNMASK_MID_PULSE);
      end
      if (next != noise.auto_mask) begin
        noise.auto_mask = next;
        noise.add_version(xing, next);
        publish_noise_mask(cycle + NOISE_MASK_AT, cycle + NOISE_MASK_AT);
      end

      // End of the interval by its length or by a commit
      noise.boundaries++;
      length_end = noise.boundaries >= (1 << noise.latched.noise_period());
      commit_cut = took && now.noise_differs(noise.latched);
      if (length_end && commit_cut) noise.cover_log.push_back(NOISE_COV_COMMIT_AT_LENGTH_END);
      if (length_end || commit_cut) noise_end(now, !length_end, cycle);
      noise.last_boundary_cycle = cycle;
    endfunction

    function void noise_end(ctc_settings now, bit commit_cut, longint cycle);
      ctc_noise_interval rec;
      ctc_noise_change ch;
      bit waiting_cut;
      waiting_cut = (noise.waiting != null);
      rec = new();
      rec.number     = noise.interval;
      rec.start_xing = noise.start_xing;
      rec.end_xing   = xing;
      rec.end_cycle  = cycle;
      rec.boundaries = noise.boundaries;
      rec.cut        = waiting_cut || commit_cut;
      rec.ended_by   = waiting_cut ? NOISE_CUT_WAITING : commit_cut ? NOISE_CUT_COMMIT : NOISE_END_LENGTH;
      rec.counts     = new[n_ch];
      foreach (noise.count[c]) rec.counts[c] = noise.count[c];
      noise.cover_log.push_back(rec.ended_by == NOISE_CUT_WAITING ? NOISE_COV_CUT_WAITING :
                                rec.ended_by == NOISE_CUT_COMMIT ? NOISE_COV_CUT_COMMIT : NOISE_COV_END_LENGTH);

      // Bank, held or taken; every end effect is made in (E,0) + 7
      if (!noise.bank_valid) begin
        noise_take_bank(rec);
        ch = noise.change(cycle + NOISE_END_AT, NOISE_F_BANK);
        ch.rec = rec;
        noise.cover_log.push_back(NOISE_COV_BANK_TAKEN);
        if (noise.release_cycle > cycle - PHASES) noise.cover_log.push_back(NOISE_COV_RELEASE_AT_END);
      end else begin
        noise.skip_cnt = sat16(noise.skip_cnt + 1);
        void'(noise.change(cycle + NOISE_END_AT, NOISE_F_SKIP, 1));
        noise.cover_log.push_back(NOISE_COV_BANK_SKIPPED);
      end
      if (rec.cut) begin
        noise.cut_cnt = sat16(noise.cut_cnt + 1);
        void'(noise.change(cycle + NOISE_END_AT, NOISE_F_CUT, 1));
      end
      if (!rec.cut && noise.latched.noise_automask()) noise_decide(rec, cycle);
      noise.intervals.push_back(rec);
      while (noise.intervals.size() > 256) void'(noise.intervals.pop_front());

      // The next interval starts here
      noise.interval = (noise.interval + 1) & 16'hFFFF;
      void'(noise.change(cycle + NOISE_END_AT, NOISE_F_INTERVAL, noise.interval));
      noise_start(now);
      publish_noise_changes(cycle + NOISE_END_AT + 1);
    endfunction

    function void noise_take_bank(ctc_noise_interval rec);
      foreach (noise.bank[c]) noise.bank[c] = rec.counts[c];
      noise.bank_num   = rec.number;
      noise.bank_cut   = rec.cut;
      noise.bank_valid = 1;
      rec.bank_taken   = 1;
    endfunction

    // Mask decision of an uncut interval, with the room left at (E,0) + 4
    function void noise_decide(ctc_noise_interval rec, longint cycle);
      ctc_noise_decision d;
      int room;
      d = new();
      d.interval   = rec.number;
      d.end_xing   = rec.end_xing;
      d.end_cycle  = cycle;
      d.apply_xing = -1;
      d.apply_cycle = -1;
      room = noise.latched.noise_limit() - noise.mask_bits(n_ch);
      if (room < 0) room = 0;
      d.room = room;
      for (int c = 0; c < n_ch; c++) begin
        if (rec.counts[c] <= noise.latched.noise_threshold()) continue;
        d.noisy.push_back(c);
        if (noise.auto_mask[c]) continue;
        if (d.masked.size() < room) d.masked.push_back(c);
        else d.flagged.push_back(c);
      end
      if (d.flagged.size() > 0) noise.cover_log.push_back(NOISE_COV_DECISION_LIMIT);
      if (d.masked.size() > 0) noise.cover_log.push_back(NOISE_COV_DECISION_ROOM);
      rec.decided = 1;
      noise.waiting = d;
      noise.decisions.push_back(d);
      while (noise.decisions.size() > 256) void'(noise.decisions.pop_front());
    endfunction

    // CMD.NOISE_RELEASE completed in cycle lo (= hi). An I2C write is
    // reported after its acknowledge, so it may have completed at or before
    // an interval end that the model has already stepped.
    function void noise_release(longint lo, longint hi);
      ctc_noise_interval rec;
      ctc_noise_change ch;
      int last;
      if (hi != lo) warnings.push_back($sformatf("noise release in the open cycles %0d to %0d", lo, hi));
      last = noise.intervals.size() - 1;
      rec  = (last >= 0) ? noise.intervals[last] : null;

      // Completed at or before (E,0) of a held bank: the bank takes the
      // interval ending at E after all
      if (rec != null && lo <= rec.end_cycle) begin
        if (last > 0 && lo <= noise.intervals[last - 1].end_cycle + NOISE_END_AT)
          warnings.push_back($sformatf("noise release reported after two interval ends"));
        if (rec.bank_taken || !noise.bank_valid) return;
        if (lo > rec.end_cycle - PHASES) noise.cover_log.push_back(NOISE_COV_RELEASE_AT_END);
        foreach (noise.changes[i])
          if (noise.changes[i].field == NOISE_F_SKIP && noise.changes[i].cycle == rec.end_cycle + NOISE_END_AT) begin
            noise.changes.delete(i);
            break;
          end
        void'(noise.change(lo, NOISE_F_VALID, 0));
        ch = noise.change(rec.end_cycle + NOISE_END_AT, NOISE_F_BANK);
        ch.rec = rec;
        noise_take_bank(rec);
        noise.skip_cnt = noise.shown_last().skip_cnt;
        noise.cover_log.push_back(NOISE_COV_BANK_TAKEN);
        publish_noise_changes(lo + 1);
        return;
      end

      // From (E,0) + 1 to (E,0) + 6 a release finds BANK_VALID 0 while the
      // bank takes interval E
      if (!noise.bank_valid) return;
      if (rec != null && rec.bank_taken && lo <= rec.end_cycle + NOISE_RELEASE_IGNORED) return;
      noise.bank_valid    = 0;
      noise.release_cycle = lo;
      void'(noise.change(lo, NOISE_F_VALID, 0));
      publish_noise_changes(lo + 1);
    endfunction

    // CMD.CLEAR completed in cycle lo (= hi) acts in lo + 1: counters,
    // LIMIT_HIT and NOISE_FLAGGED. Changes made in that cycle or later still
    // count, also those the model has already stepped.
    function void noise_clear(longint lo, longint hi);
      ctc_noise_shown last;
      if (hi != lo) warnings.push_back($sformatf("CMD.CLEAR in the open cycles %0d to %0d", lo, hi));
      void'(noise.change(lo + 1, NOISE_F_CLEAR));
      last = noise.shown_last();
      noise.skip_cnt  = last.skip_cnt;
      noise.cut_cnt   = last.cut_cnt;
      noise.mask_cnt  = last.mask_cnt;
      noise.flag_cnt  = last.flag_cnt;
      noise.limit_hit = last.limit_hit;
      noise.flagged   = last.flagged;
      publish_noise_changes(lo + 1);
    endfunction

    // A write of AUTO_MASK[w]: marks for the next boundary
    function void noise_clear_request(int w, bit [15:0] data, longint lo, longint hi);
      bit [MAX_CH-1:0] bits;
      if (w >= n_boards || data == 0) return;
      if (lo <= noise.last_boundary_cycle)
        warnings.push_back($sformatf("AUTO_MASK clear completed in cycle %0d, reported after the boundary of cycle %0d",
                                     lo, noise.last_boundary_cycle));
      bits = '0;
      bits[16 * w +: 16] = data;
      noise.clear_bits.push_back(bits);
      noise.clear_lo.push_back(lo);
      noise.clear_hi.push_back(hi);
      noise.pending_clear |= bits;
    endfunction

    function bit [15:0] noise_status();
      bit shown;
      shown = (noise.waiting != null) && noise.waiting.shown;
      return {12'd0, shown, noise.limit_hit, noise.bank_cut, noise.bank_valid};
    endfunction

    // Every register value of s, new from lo, the old ones kept up to hi
    function void show_noise(ctc_noise_shown s, longint lo, longint hi, bit bank);
      history.set(A_NOISE_STATUS, s.status(), lo, hi);
      history.set(A_NOISE_BANK_NUM, s.bank_num, lo, hi);
      history.set(A_NOISE_INTERVAL, s.interval, lo, hi);
      history.set(A_NOISE_SKIP_CNT, s.skip_cnt, lo, hi);
      history.set(A_NOISE_CUT_CNT, s.cut_cnt, lo, hi);
      history.set(A_NOISE_MASK_CNT, s.mask_cnt, lo, hi);
      history.set(A_NOISE_FLAG_CNT, s.flag_cnt, lo, hi);
      for (int w = 0; w < n_boards; w++) history.set(A_NOISE_FLAGGED + w, s.flagged[16 * w +: 16], lo, hi);
      if (bank) for (int c = 0; c < n_ch; c++) history.set(A_NOISE_COUNT + c, s.count(c), lo, hi);
    endfunction

    // Places the register changes shown from cycle t on again, after a
    // change has been added there
    function void publish_noise_changes(longint t);
      ctc_noise_shown s;
      bit bank;
      longint old_end;
      s = noise.shown_base.copy();
      foreach (noise.changes[i]) if (noise.changes[i].shown_from() < t) s.apply(noise.changes[i]);
      history.rewind(A_NOISE_STATUS, t);
      for (int a = A_NOISE_BANK_NUM; a <= A_NOISE_FLAG_CNT; a++) history.rewind(a, t);
      for (int w = 0; w < n_boards; w++) history.rewind(A_NOISE_FLAGGED + w, t);
      for (int c = 0; c < n_ch; c++) history.rewind(A_NOISE_COUNT + c, t);

      // Changes shown from one cycle make one step of the registers
      bank    = 0;
      old_end = 0;
      foreach (noise.changes[i]) begin
        ctc_noise_change ch;
        ch = noise.changes[i];
        if (ch.shown_from() < t) continue;
        s.apply(ch);
        bank |= ch.field == NOISE_F_VALID || ch.field == NOISE_F_BANK;
        if (ch.old_until() > old_end) old_end = ch.old_until();
        if (i + 1 < noise.changes.size() && noise.changes[i + 1].shown_from() == ch.shown_from()) continue;
        show_noise(s, ch.shown_from(), old_end, bank);
        bank    = 0;
        old_end = 0;
      end
    endfunction

    function void publish_noise_mask(longint lo, longint hi);
      for (int w = 0; w < n_boards; w++) history.set(A_AUTO_MASK + w, noise.auto_mask[16 * w +: 16], lo, hi);
    endfunction

    function void publish_noise_all(longint lo, longint hi);
      show_noise(noise.shown_base, lo, hi, 1);
      publish_noise_mask(lo, hi);
    endfunction

    // A noise register as a single read sees it: known once it has held its
    // value for longer than a read lasts
    function bit noise_read(bit [15:0] address, output bit [15:0] value);
      value = 0;
      if (!history.known(address)) return 1;
      if (history.since(address) > xing_cycle - NOISE_QUIET) return 0;
      value = 16'(history.current(address));
      return 1;
    endfunction

    function bit is_noise_address(bit [15:0] address);
      return (address >= A_NOISE_STATUS && address <= A_NOISE_FLAG_CNT) ||
             (address >= A_NOISE_FLAGGED && address < A_NOISE_FLAGGED + 16) ||
             (address >= A_AUTO_MASK && address < A_AUTO_MASK + 16) ||
             (address >= A_NOISE_COUNT && address < A_NOISE_COUNT + 256);
    endfunction

    // -----------------------------------------------------------------------
    // Test pulses
    // -----------------------------------------------------------------------
    function void fire_pulses(bit cal, ctc_settings s);
      int count, spacing;
      bit [15:0] mask;
      if (xing <= tp_busy_until) begin
        tp_ignored_cnt = sat16(tp_ignored_cnt + 1);
        tp_ignored = 1;
        if (xing <= drift.gap_busy_until) drift.tp_ignored_by_gap++;
        return;
      end
      count   = cal ? s.cal_count() : 1;
      spacing = s.cal_spacing();
      tp_busy_until = xing + 10 + (count - 1) * (cal ? spacing : 0);
      tp_busy_from  = xing;
      tp_pulse_end  = -1;
      mask    = s.tp_mask();
      for (int n = 0; n < count; n++) begin
        longint p;
        p = xing + n * spacing;
        for (int b = 0; b < n_boards; b++) begin
          longint start;
          if (!mask[b]) continue;
          start = BINS * (p + 1 + s.tp_coarse(b)) + s.tp_fine(b);
          tp_start[b].push_back(start);
          tp_end[b].push_back(start + s.tp_width());
          if (start + s.tp_width() > tp_pulse_end) tp_pulse_end = start + s.tp_width();
        end
      end
      tp_fired++;
      open_tp_fired();
    endfunction

    // Expected m_tp_samples of board b in phase k of crossing x
    function bit [3:0] tp_word(int b, longint x, int k);
      bit [3:0] w;
      longint lo;
      w  = 0;
      lo = BINS * x + 4 * k;
      while (tp_end[b].size() > 0 && tp_end[b][0] <= lo - 400) begin
        void'(tp_start[b].pop_front());
        void'(tp_end[b].pop_front());
      end
      for (int i = 0; i < tp_start[b].size(); i++)
        for (int j = 0; j < 4; j++)
          if (lo + j >= tp_start[b][i] && lo + j < tp_end[b][i]) w[j] = 1;
      return w;
    endfunction

    // -----------------------------------------------------------------------
    // Event slots and events
    // -----------------------------------------------------------------------
    // Trailer of a slot-holding event or frame transferred in this cycle
    function void trailer_transferred(longint cycle, bit frame = 0);
      slot_free_cycle.push_back(cycle + 2);
      if (frame) frame_free_cycle.push_back(cycle + 2);
    endfunction

    // Header 0 of an event or frame transferred in this cycle
    function void header_transferred(longint cycle);
      header_count_cycle.push_back(cycle + 2);
    endfunction

    function int free_slots(longint cycle);
      int freed;
      freed = 0;
      foreach (slot_free_cycle[i]) if (slot_free_cycle[i] <= cycle) freed++;
      return EVENT_SLOTS - slots_used + freed;
    endfunction

    function bit busy_at(longint cycle);
      return free_slots(cycle) <= cfg.at(xing).busy_threshold();
    endfunction

    function longint requests_waiting();
      return requests_decided - headers_counted;
    endfunction

    function void count_transfers(longint cycle);
      while (slot_free_cycle.size() > 0 && slot_free_cycle[0] <= cycle) begin
        void'(slot_free_cycle.pop_front());
        slots_used--;
        slot_change_cycle = cycle;
      end
      while (frame_free_cycle.size() > 0 && frame_free_cycle[0] <= cycle) begin
        void'(frame_free_cycle.pop_front());
        frames_held--;
      end
      while (header_count_cycle.size() > 0 && header_count_cycle[0] <= cycle) begin
        void'(header_count_cycle.pop_front());
        headers_counted++;
      end
    endfunction

    // Slot decisions of L1As at phase 9 of crossing r, in the given cycle
    function void decide_slots(longint r, longint cycle);
      decide(r, cycle, 1);
    endfunction

    // Slot decisions of stream requests at phase 2 of crossing r
    function void decide_streams(longint r, longint cycle);
      decide(r, cycle, 0);
    endfunction

    // Decisions in release order, a stream request ahead of the L1A of its
    // own crossing. Each kind is decided only at its own phase, so a
    // decision that a short crossing held back waits for that phase of a
    // later crossing, and the requests behind it wait with it.
    function void decide(longint r, longint cycle, bit l1a_step);
      count_transfers(cycle);
      forever begin
        longint key[3];
        int     next;
        key[REQ_STREAM] = (stream_released.size() > 0 && stream_released[0].release_xing <= r) ?
                          4 * stream_released[0].release_xing + REQ_STREAM : -1;
        key[REQ_L1A]    = (released.size() > 0 && released[0].release_xing <= r) ?
                          4 * released[0].release_xing + REQ_L1A : -1;
        key[REQ_R3]     = (r3_released.size() > 0 && r3_released[0].release_xing <= r) ?
                          4 * r3_released[0].release_xing + REQ_R3 : -1;
        next = -1;
        foreach (key[k]) if (key[k] >= 0 && (next < 0 || key[k] < key[next])) next = k;
        if (next < 0 || (next == REQ_STREAM) == l1a_step) break;
        case (next)
          REQ_STREAM: decide_stream(stream_released.pop_front(), r, cycle);
          REQ_L1A:    decide_l1a(released.pop_front(), cycle);
          default:    decide_r3(r3_released.pop_front(), r, cycle);
        endcase
      end
    endfunction

    // Cycle n of the block, in phase p of crossing x: the slot decisions.
    // Requests are decided one per cycle in arrival order, each in the first
    // cycle in which it is due, and an R3 in the cycle of the L1A of its own
    // crossing.
    function void decide_due(longint n, longint x, int p);
      bit l1a_of;
      longint l1a_xing;
      count_transfers(n);
      if (p == 0) due_start[x] = n;
      if (p == 1) due_phase1[x] = n;
      if (p == 8) due_phase8[x] = n;
      if (p == 0 && due_start.exists(x - 64)) begin
        due_start.delete(x - 64);
        due_phase1.delete(x - 64);
        due_phase8.delete(x - 64);
      end
      l1a_of = 0;
      forever begin
        longint key[3];
        int     next;
        key[REQ_STREAM] = (stream_released.size() > 0) ? 4 * stream_released[0].arrival + REQ_STREAM : -1;
        key[REQ_L1A]    = (released.size() > 0) ? 4 * released[0].arrival + REQ_L1A : -1;
        key[REQ_R3]     = (r3_released.size() > 0) ? 4 * r3_released[0].arrival + REQ_R3 : -1;
        next = -1;
        foreach (key[k]) if (key[k] >= 0 && (next < 0 || key[k] < key[next])) next = k;
        if (next < 0) break;
        if (l1a_of) begin
          if (next == REQ_R3 && r3_released[0].release_xing == l1a_xing)
            decide_r3(r3_released.pop_front(), x, n);
          break;
        end
        case (next)
          REQ_STREAM: begin
            if (!due(stream_released[0].release_xing, stream_released[0].arrival, due_phase1, n)) break;
            decide_stream(stream_released.pop_front(), x, n);
            break;
          end
          REQ_L1A: begin
            if (!due(released[0].release_xing, released[0].arrival, due_phase8, n)) break;
            l1a_xing = released[0].release_xing;
            decide_l1a(released.pop_front(), n);
            l1a_of = 1;
          end
          default: begin
            if (!due(r3_released[0].release_xing, r3_released[0].arrival, due_phase8, n)) break;
            decide_r3(r3_released.pop_front(), x, n);
            break;
          end
        endcase
      end
    endfunction

    // A request of crossing r is due from the cycle after its decision
    // phase of r, or, when r ended before that phase, from the cycle after
    // (r+1, 0) and after its arrival
    function bit due(longint r, longint arrival, const ref longint phase_cycle[longint], input longint n);
      if (phase_cycle.exists(r)) return n > phase_cycle[r];
      if (due_start.exists(r + 1)) return n > due_start[r + 1] && n > arrival;
      return 0;
    endfunction

    // Buffer rule of an R3 at its decision, with the R3_BUFFERS in force
    function void decide_r3(ctc_r3 q, longint r, longint cycle);
      ctc_event e;
      int limit;
      bit refused;
      while (r3_free_cycle.size() > 0 && r3_free_cycle[0] <= cycle) begin
        void'(r3_free_cycle.pop_front());
        r3_held--;
      end
      limit = cfg.at(r).r3_buffers();
      refused = request_refused(REQ_R3, q.release_xing);
      if (r3_held < limit && !refused) begin
        r3_held++;
        if (r3_held > r3_held_max) r3_held_max = r3_held;
        e = build_packet(q, r3_pending_lost, r3_pending_floss | q.floss, 1);
        r3_pending_lost  = 0;
        r3_pending_floss = 0;
        packet_queue.push_back(e);
        request_decided(REQ_R3, q.release_xing, cycle, 0, e);
        r3_taken++;
        r3_packets_total++;
        return;
      end
      if (!refused) void'(build_packet(q, 0, 0, 1));
      request_decided(REQ_R3, q.release_xing, cycle, 1, null);
      r3_lost_cnt      = sat16(r3_lost_cnt + 1);
      r3_lost          = 1;
      r3_pending_lost  = 1;
      r3_pending_floss |= q.floss;
      r3_lost_since_reset++;
      r3_lost_total++;
      note_history(r3_lost_history_cycle, r3_lost_history_value, cycle, r3_lost_cnt, 8192);
    endfunction

    // Trailer of a packet transferred in this cycle; its buffer counts as
    // held at decisions up to two cycles later
    function void packet_trailer_transferred(longint cycle);
      r3_free_cycle.push_back(cycle + 2);
    endfunction

    // Packet of an R3 with the flags it carries; the record read counts
    // in the level-1 counters whether or not the R3 is lost
    function ctc_event build_packet(ctc_r3 q, bit lost, bit floss, bit count);
      ctc_event  e;
      ctc_record rec;
      bit [MAX_CH-1:0] region;
      bit sbe;
      int bcid_t, count_r;
      e = new();
      e.packet       = 1;
      e.l1id         = q.number;
      e.mask         = q.mask;
      e.trig         = q.trig;
      e.first        = q.trig;
      e.length       = 1;
      e.release_xing = q.release_xing;
      e.lost_flag_r3 = lost;
      e.floss_flag   = floss;
      e.enqueue_cycle = -1;
      e.record_take  = -1;
      region = region_map(q.mask);
      rec = level1_read(q.trig, q.release_xing, count);
      sbe = rec.sbe_words > 0 && !rec.nodata;
      if (count && sbe) l1_sbe_cnt = sat16(l1_sbe_cnt + rec.sbe_words);
      if (count && rec.dbe && !rec.nodata) l1_dbe_cnt = sat16(l1_dbe_cnt + rec.dbe_words);
      bcid_t = (rec.nodata || rec.dbe) ? 0 : rec.bcid;
      e.words.push_back({WT_PKT0, q.mask, 24'(q.number)});
      if (rec.dbe && !rec.nodata) begin
        e.words.push_back({WT_PKT1, lost, floss, 1'b0, 1'b1, sbe, 1'b0, 1'b0, 9'd0, 12'd0});
        e.words.push_back({WT_XING, 3'd0, 1'b0, 1'b1, 1'b0, 1'b0, 9'd0, 12'd0});
      end else begin
        count_r = $countones(rec.map & region);
        e.words.push_back({WT_PKT1, lost, floss, rec.nodata, 1'b0, sbe, rec.trunc, rec.overflow, 9'd0,
                           12'(bcid_t)});
        e.words.push_back({WT_XING, 3'd0, rec.nodata, 1'b0, rec.trunc, rec.overflow, 9'(count_r),
                           12'(rec.bcid)});
        for (int j = 0; j < rec.count && j < REC_SLOTS; j++)
          if (region[rec.slot_ch[j]])
            e.words.push_back({WT_HIT, 3'd0, rec.slot_double[j], 8'(rec.slot_ch[j]), 2'd0,
                               6'(rec.slot_fine[j]), 2'd0, 6'(rec.slot_tot[j])});
        if (rec.trunc) begin
          bit [MAX_CH-1:0] kept;
          kept = rec.map & region;
          for (int j = 0; j < n_ch / 32; j++) e.words.push_back(kept[32 * j +: 32]);
        end
      end
      e.words.push_back({WT_TRAILER, 12'(q.number), 16'(e.words.size() + 1)});
      return e;
    endfunction

    // Channels of the region: channel c is in region (c / 16) mod 4
    function bit [MAX_CH-1:0] region_map(bit [3:0] mask);
      bit [MAX_CH-1:0] m;
      m = '0;
      for (int c = 0; c < n_ch; c++) m[c] = mask[(c / 16) % 4];
      return m;
    endfunction

    // The slot decision looks at the free slots only. The descriptor entries
    // are judged at the enqueue cycle.
    function void decide_l1a(ctc_l1a cmd, longint cycle);
      ctc_event e;
      bit busy, refused, kept;
      refused = request_refused(REQ_L1A, cmd.release_xing);
      busy = refused || (slots_used >= EVENT_SLOTS);
      e = build_event(cmd, busy);
      kept = 1;
      if (refused) begin
        e.busy_header1 = e.run_header1;
        e.words[1]     = e.run_header1;
        kept = refused_run_step(cmd.release_xing, e, cycle);
      end
      if (!busy) begin
        slots_used++;
        slot_change_cycle = cycle;
      end
      else if (kept && busy_event_cnt < 65535) busy_event_cnt++;
      requests_decided++;
      if (cmd.release_xing == last_stream_xing) stream_cover.push_back(STREAM_SAME_XING);
      request_decided(REQ_L1A, cmd.release_xing, cycle, 0, kept ? e : null);
      if (!kept) return;
      event_queue.push_back(e);
      events_total++;
    endfunction

    // A refused L1A decided in cycle d joins the tail run or opens a run.
    // The tail run is kept only until an admitted request is decided, so it
    // is always of the same anchor as the L1A. Past FOLLOW_ON_MAX follow-on
    // runs the L1A joins the tail run anyway with L1ID_NA, or yields no event
    // when that run is full.
    function bit refused_run_step(longint r, ctc_event e, longint d);
      ctc_refused_run run;
      int at, follow_ons;
      at = -1;
      foreach (intake[i]) if (intake[i].kind == REQ_L1A && intake[i].release_xing == r) at = i;
      if (at < 0) begin
        warnings.push_back($sformatf("refused L1A released in %0d that the intake does not hold", r));
        return 1;
      end
      run = tail_run;
      if (run != null && run_stays(run, d)) begin
        if (run.count < REFUSED_RUN_MAX && !run.l1id_na && run.next_l1id == e.l1id) begin
          join_refused_run(run, e);
          intake[at].run = run;
          return 1;
        end
        follow_ons = 0;
        foreach (refused_runs[i]) if (refused_runs[i].follow_on && run_stays(refused_runs[i], d)) follow_ons++;
        if (follow_ons >= FOLLOW_ON_MAX) begin
          run_lost = 1;
          intake[at].run = run;
          if (run.count >= REFUSED_RUN_MAX) return 0;
          run.l1id_na = 1;
          mark_l1id_na(e);
          join_refused_run(run, e);
          return 1;
        end
      end

      // A new run, a follow-on run when the tail run stays
      run = new();
      run.opened    = d;
      run.left      = -1;
      run.follow_on = tail_run != null && run_stays(tail_run, d);
      run.entered   = 0;
      run.count     = 0;
      run.keep      = 0;
      run.l1id_na   = 0;
      join_refused_run(run, e);
      refused_runs.push_back(run);
      tail_run = run;
      intake[at].run  = run;
      follow_ons = 0;
      foreach (refused_runs[i]) if (refused_runs[i].follow_on && run_stays(refused_runs[i], d)) follow_ons++;
      if (follow_ons > follow_on_most) follow_on_most = follow_ons;
      return 1;
    endfunction

    function void join_refused_run(ctc_refused_run run, ctc_event e);
      run.count++;
      if (run.count > refused_run_most) refused_run_most = run.count;
      if (!run.l1id_na) run.keep++;
      run.next_l1id = (e.l1id + 1) % L1ID_MOD;
      run.events.push_back(e);
    endfunction

    // Whether a refused run has not left the run queue by cycle n. It
    // leaves in the first cycle after its opening decision in which every
    // entry ahead of it has left.
    function bit run_stays(ctc_refused_run run, longint n);
      if (run.left >= 0) return run.left > n;
      return !run_leaves_at(run, n);
    endfunction

    function bit run_leaves_at(ctc_refused_run run, longint n);
      if (run.left >= 0 || run.opened >= n) return 0;
      foreach (intake[j]) begin
        if (intake[j].refused && intake[j].kind != REQ_L1A) continue;
        if (!intake[j].refused && intake[j].taken >= intake[j].reads_window) continue;
        if (intake[j].refused && intake[j].enqueue >= 0) continue;
        return intake[j].refused && intake[j].run == run;
      end
      return 0;
    endfunction

    // Slot rule of a stream request; a lost frame's records are still read
    function void decide_stream(ctc_stream_req q, longint r, longint cycle);
      int limit;
      bit cap, free, room, refused;
      limit = cfg.at(r).stream_slots();
      if (limit == 0) stream_cover.push_back(STREAM_SLOTS_NONE);
      if (limit == EVENT_SLOTS) stream_cover.push_back(STREAM_SLOTS_ALL);
      cap  = frames_held < limit;
      free = slots_used < EVENT_SLOTS;
      room = requests_waiting() < WAIT_LIMIT;
      refused = request_refused(REQ_STREAM, q.release_xing);
      if (cap && free && room && !refused) begin
        slots_used++;
        slot_change_cycle = cycle;
        frames_held++;
        requests_decided++;
        if (frames_held > max_frames_held) max_frames_held = frames_held;
        event_queue.push_back(build_frame(q, lost_pending));
        request_decided(REQ_STREAM, q.release_xing, cycle, 0, event_queue[$]);
        lost_pending     = 0;
        last_stream_xing = q.release_xing;
        frames_total++;
        return;
      end
      if (!refused) void'(build_frame(q, 1'b0));
      request_decided(REQ_STREAM, q.release_xing, cycle, 1, null);
      stream_lost_cnt = sat16(stream_lost_cnt + 1);
      stream_lost     = 1;
      lost_pending    = 1;
      frames_lost++;
      if (refused) begin
        lost_refused++;
      end else if (!cap) begin
        lost_at_cap++;
        stream_cover.push_back(STREAM_LOST_CAP);
      end else if (!free) begin
        lost_at_full++;
        stream_cover.push_back(STREAM_LOST_FULL);
      end else begin
        lost_at_limit++;
        stream_cover.push_back(STREAM_LOST_LIMIT);
      end
      note_history(lost_history_cycle, lost_history_value, cycle, stream_lost_cnt);
    endfunction

    // -----------------------------------------------------------------------
    // Record intake and descriptor entries
    // -----------------------------------------------------------------------
    // Requests in the order in which they reach the matcher, a stream
    // request first within one cycle and an R3 behind the L1A of its own
    // crossing. A request arrives a fixed time after the start of its
    // release crossing, whatever the length of that crossing.
    function void add_request(int kind, longint r, int lead, int window, int trail, longint trig = -1);
      ctc_request q;
      int at;
      q.arrival      = xing_cycle + ((kind == REQ_STREAM) ? FRAME_ARRIVAL : L1A_ARRIVAL);
      q.key          = 4 * q.arrival + kind;
      q.kind         = kind;
      q.release_xing = r;
      q.arrive       = -1;
      q.late         = 0;
      q.reads_before = lead;
      q.reads_window = window;
      q.reads_after  = trail;
      q.issued       = 0;
      q.taken        = 0;
      q.decided      = -1;
      q.enqueue      = -1;
      q.last_take    = -1;
      q.lost         = 0;
      q.refused      = 0;
      q.trig         = trig;
      q.ev           = null;
      at = intake.size();
      while (at > 0 && intake[at - 1].key > q.key) at--;
      intake.insert(at, q);
    endfunction

    function void request_decided(int kind, longint r, longint cycle, bit lost, ctc_event e);
      foreach (intake[i]) begin
        if (intake[i].kind != kind || intake[i].release_xing != r) continue;
        intake[i].decided = cycle;
        intake[i].lost    = lost;
        intake[i].ev      = e;
        if (!intake[i].refused) tail_run = null;
        else if (kind != REQ_L1A) intake[i].enqueue = cycle + 1;
        return;
      end
      warnings.push_back($sformatf("decision of a request released in %0d that the intake does not hold", r));
    endfunction

    // First cycle of each trailer on m_data, events counted from reset
    function void trailer_offered(longint cycle);
      offer_cycle[trailers_offered] = cycle;
      trailers_offered++;
      last_event_offer = cycle;
    endfunction

    // -----------------------------------------------------------------------
    // Packer choices between events, frames and packets
    // -----------------------------------------------------------------------
    // First trailer cycle of the unit on m_data, a boundary
    function void unit_trailer_offered(longint cycle, bit packet);
      if (!packet) trailer_offered(cycle);
      arb_open        = 1;
      arb_last_packet = packet;
      arb_boundary    = cycle;
    endfunction

    // Oldest event or frame the packer has not chosen, and whether it
    // waits in cycle n
    function bit event_waiting(longint n, output ctc_event e);
      e = null;
      foreach (event_queue[i]) begin
        if (event_queue[i].chosen_cycle >= 0) continue;
        e = event_queue[i];
        break;
      end
      if (e == null || e.enqueue_cycle < 0) return 0;
      if (e.run_form == 1) return last_event_offer >= 0 && n >= last_event_offer + 1;
      return n >= e.enqueue_cycle + PACKER_TAKE;
    endfunction

    function bit packet_waiting(longint n, output ctc_event e);
      e = null;
      foreach (packet_queue[i]) begin
        if (packet_queue[i].chosen_cycle >= 0) continue;
        e = packet_queue[i];
        break;
      end
      return e != null && e.enqueue_cycle >= 0 && n >= e.enqueue_cycle + PACKER_TAKE;
    endfunction

    // The choice of cycle n, made from the boundary on: a waiting packet
    // first, unless the unit before was a packet and an event or frame waits
    function void arbitrate(longint n);
      ctc_event ev, pk;
      bit ev_wait, pk_wait, pick_packet;
      ctc_choice c;
      arb_driven = 1;
      if (!arb_open) return;
      ev_wait = event_waiting(n, ev);
      pk_wait = packet_waiting(n, pk);
      if (!ev_wait && !pk_wait) return;
      pick_packet = pk_wait && (!arb_last_packet || !ev_wait);
      c.cycle  = n;
      c.packet = pick_packet;
      c.other_waiting = pick_packet ? ev_wait : pk_wait;
      c.other_takes   = pick_packet ? (ev_wait && ev.run_form != 1) : pk_wait;
      if (pick_packet) begin
        pk.chosen_cycle = n;
        c.takes = 1;
      end else begin
        ev.chosen_cycle = n;
        c.takes = (ev.run_form != 1);
        if (c.takes && ev.ordinal >= 0) take_of[ev.ordinal] = n;
      end
      choices.push_back(c);
      arb_open = 0;
    endfunction

    // The oldest unit of the kind, chosen in cycle n because the block sent
    // it, where the model's choice is not exact or was wrong
    function void force_choice(longint n, bit packet);
      ctc_choice c;
      ctc_event  e;
      e = null;
      if (packet) begin
        foreach (packet_queue[i]) if (packet_queue[i].chosen_cycle < 0) begin
          e = packet_queue[i];
          break;
        end
      end else begin
        foreach (event_queue[i]) if (event_queue[i].chosen_cycle < 0) begin
          e = event_queue[i];
          break;
        end
      end
      c.cycle  = n;
      c.packet = packet;
      c.takes  = 1;
      c.other_waiting = 0;
      c.other_takes   = 0;
      if (e != null) begin
        e.chosen_cycle = n;
        if (!packet) begin
          c.takes = (e.run_form != 1);
          if (c.takes && e.ordinal >= 0) take_of[e.ordinal] = n;
        end
      end
      choices.push_front(c);
      arb_open = 0;
    endfunction

    // Undoes a choice of the wrong kind and puts the block's in its place
    function void swap_choice(ctc_choice c, bit packet);
      if (c.packet) begin
        for (int i = packet_queue.size() - 1; i >= 0; i--)
          if (packet_queue[i].chosen_cycle == c.cycle) begin
            packet_queue[i].chosen_cycle = -1;
            break;
          end
      end else begin
        for (int i = event_queue.size() - 1; i >= 0; i--)
          if (event_queue[i].chosen_cycle == c.cycle) begin
            event_queue[i].chosen_cycle = -1;
            if (take_of.exists(event_queue[i].ordinal)) take_of.delete(event_queue[i].ordinal);
            break;
          end
      end
      force_choice(c.cycle, packet);
      void'(choices.pop_front());
    endfunction

    // The cycle in which the packer took an entry, -1 while not known. When
    // the packer's choices are not stepped, no packet is sent, and the
    // entry is taken at the later of its wait and the trailer before it.
    function longint take_cycle(ctc_descriptor d);
      longint take, last;
      last = (d.split >= 0) ? d.split : d.first;
      if (take_of.exists(last)) return take_of[last];
      if (arb_driven) return -1;
      take = d.enqueue + PACKER_TAKE;
      if (last == 0) return take;
      if (!offer_cycle.exists(last - 1)) return -1;
      return (offer_cycle[last - 1] > take) ? offer_cycle[last - 1] : take;
    endfunction

    // Cycle n of the block, in phase p of crossing x: the level-1 reads of
    // the matcher, the records taken, and the requests entering the queue
    function void intake_cycle(longint n, longint x, int p);
      bit write_now;
      int outstanding;
      int waiting;
      int held;
      bit retiring;

      // Buffer writes, 23 cycles after the start of every crossing from 2
      if (p == 0) begin
        xing_start[x] = n;
        if (xing_start.exists(x - 64)) xing_start.delete(x - 64);
        if (x >= 2) write_cycles.push_back(n + L1_WRITE_AT);
      end
      while (write_cycles.size() > 0 && write_cycles[0] < n) void'(write_cycles.pop_front());
      write_now = (write_cycles.size() > 0 && write_cycles[0] == n);

      // Requests reaching the matcher. One that the model released only
      // after its arrival, in a crossing that a wrong-phase strobe inserted,
      // is read late, and its enqueue cycle is not exact.
      // A request is admitted while fewer than ADMIT_LIMIT admitted ones,
      // those ahead of it in this cycle included, wait for records
      waiting = 0;
      foreach (intake[i]) begin
        if (intake[i].arrive >= 0 && !intake[i].refused && intake[i].taken < intake[i].reads_window) waiting++;
        if (intake[i].arrive >= 0 || n < intake[i].arrival) continue;
        intake[i].arrive = n;
        if (intake[i].arrival < n) begin
          intake[i].late = 1;
          loose_until = n + 1000;
        end
        if (waiting < ADMIT_LIMIT) begin
          waiting++;
          continue;
        end
        refuse(i, n);
      end

      // The request queue holds the admitted requests until their last
      // record, the refused queue the refused ones until their decision
      held = 0;
      foreach (intake[i]) if (intake[i].arrive >= 0 && !intake[i].refused && intake[i].taken < intake[i].reads_window) held++;
      if (held > request_queue_most) request_queue_most = held;
      held = 0;
      foreach (intake[i]) if (intake[i].arrive >= 0 && intake[i].refused && intake[i].decided < 0) held++;
      if (held > refused_queue_most) begin
        refused_queue_most = held;
        if (held > REFUSED_QUEUE)
          warnings.push_back($sformatf("%0d refused requests wait for their decision in cycle %0d, more than the refused queue of %0d, whose drops the model does not follow",
                                       held, n, REFUSED_QUEUE));
      end

      // Requests whose last window record was taken in the cycle before
      while (intake.size() > 0 && intake[0].enqueue >= 0 && intake[0].enqueue <= n)
        enter_queue(intake.pop_front());

      // One read per cycle, refused in the buffer's write cycle and issued
      // again in the next
      outstanding = 0;
      foreach (window_reads[i])
        if (window_reads[i].issue < n && (window_reads[i].take < 0 || window_reads[i].take >= n - 1))
          outstanding++;
      if (read_refused) begin
        if (!write_now) begin
          read_refused = 0;
          last_accept  = n;
          if (refused_window) window_reads[$].offer = n + OFFER_DELAY;
        end
      end else begin
        foreach (intake[i]) begin
          int reads;
          bit window;
          reads = intake[i].reads_before + intake[i].reads_window + intake[i].reads_after;
          if (intake[i].issued >= reads) continue;
          if (intake[i].arrive < 0 || n < intake[i].arrive + FIRST_READ || n <= last_accept) break;
          window = intake[i].issued >= intake[i].reads_before &&
                   intake[i].issued < intake[i].reads_before + intake[i].reads_window;
          if (window && outstanding >= WINDOW_WAIT) break;
          intake[i].issued++;
          if (window) begin
            ctc_window_read w;
            w.key   = intake[i].key;
            w.issue = n;
            w.offer = write_now ? -1 : n + OFFER_DELAY;
            w.take  = -1;
            window_reads.push_back(w);
          end
          if (write_now) begin
            read_refused   = 1;
            refused_window = window;
          end else last_accept = n;
          break;
        end
      end

      // A refused run with every request and run ahead gone leaves in a cycle of
      // its own, after the decision that opened it, and enters the
      // descriptor queue in the next cycle. Refused stream requests and R3s
      // take no entry.
      retiring = 0;
      foreach (intake[j]) begin
        if (intake[j].refused && intake[j].kind != REQ_L1A) continue;
        if (!intake[j].refused && intake[j].taken >= intake[j].reads_window) continue;
        if (intake[j].refused && intake[j].enqueue >= 0) continue;
        if (intake[j].refused) begin
          ctc_refused_run run;
          retiring = 1;
          run = intake[j].run;
          if (run != null && run_leaves_at(run, n)) begin
            run.left = n;
            foreach (intake[k]) if (intake[k].refused && intake[k].run == run) begin
              intake[k].last_take = n;
              intake[k].enqueue   = n + 1;
            end
          end
        end
        break;
      end

      // The oldest waiting record is taken once offered, after the slot
      // decision of its request
      if (!retiring) foreach (window_reads[i]) begin
        if (window_reads[i].take >= 0) continue;
        if (window_reads[i].offer < 0 || window_reads[i].offer > n) break;
        foreach (intake[j]) begin
          if (intake[j].key != window_reads[i].key) continue;
          if (intake[j].decided < 0 || intake[j].decided >= n) break;
          window_reads[i].take = n;
          intake[j].taken++;
          intake[j].last_take = n;
          if (intake[j].taken == intake[j].reads_window) intake[j].enqueue = n + 1;
          break;
        end
        break;
      end
      while (window_reads.size() > 0 && window_reads[0].take >= 0 && window_reads[0].take < n - 1)
        void'(window_reads.pop_front());

      // Refused runs held until they leave
      while (refused_runs.size() > 0 && refused_runs[0].left >= 0 && refused_runs[0].left <= n)
        void'(refused_runs.pop_front());
      if (refused_runs.size() > run_queue_most) begin
        run_queue_most = refused_runs.size();
        if (run_queue_most > RUN_QUEUE)
          warnings.push_back($sformatf("%0d refused runs held in cycle %0d, more than the run queue of %0d",
                                       run_queue_most, n, RUN_QUEUE));
      end
    endfunction

    // A refused request issues no read, and a refused L1A takes back its
    // three-bunch update
    function void refuse(int i, longint n);
      intake[i].refused      = 1;
      intake[i].reads_before = 0;
      intake[i].reads_window = 0;
      intake[i].reads_after  = 0;
      if (intake[i].kind == REQ_L1A) three_bunch(intake[i].trig, 1);
      admit_refused = 1;
      refusals[intake[i].kind]++;
      if (first_refusal < 0) first_refusal = n;
      last_refusal = n;
    endfunction

    // Admitted requests that have arrived and still wait for records
    function int admitted_waiting();
      int count;
      count = 0;
      foreach (intake[i]) if (intake[i].arrive >= 0 && !intake[i].refused && intake[i].taken < intake[i].reads_window) count++;
      return count;
    endfunction

    function bit request_refused(int kind, longint r);
      foreach (intake[i]) if (intake[i].kind == kind && intake[i].release_xing == r) return intake[i].refused;
      return 0;
    endfunction

    // The outcome of a request at its enqueue cycle E, against the entries
    // in use at the start of E
    function void enter_queue(ctc_request q);
      ctc_event e;
      int  used, tail;
      bit  joins;
      longint enqueue;
      enqueue = q.enqueue;
      if (q.kind == REQ_R3) begin
        if (!q.lost && q.ev != null) begin
          q.ev.record_take   = q.last_take;
          q.ev.enqueue_cycle = q.last_take + COUNT_LAG;
        end
        return;
      end
      last_enqueue = enqueue;
      if (q.lost) return;
      if (q.refused) begin
        if (q.run == null)
          warnings.push_back($sformatf("refused L1A released in %0d enters the queue before its decision",
                                       q.release_xing));
        else if (!q.run.entered) enter_run(q.run, enqueue);
        return;
      end
      if (q.ev == null) begin
        warnings.push_back($sformatf("request released in %0d enters the queue before its decision",
                                     q.release_xing));
        return;
      end
      while (entries.size() > 0) begin
        longint take;
        take = take_cycle(entries[0]);
        if (take < 0 || take >= enqueue) break;
        if (entries[0].first > 0) offer_cycle.delete(entries[0].first - 1);
        if (entries[0].split > 0) offer_cycle.delete(entries[0].split - 1);
        void'(entries.pop_front());
      end
      used = entries.size();
      tail = used - 1;
      if (used > most_entries) most_entries = used;
      e = q.ev;
      e.ordinal        = events_entered;
      e.enqueue_cycle  = enqueue;
      e.entries_in_use = used;
      if (enqueue < loose_until && used >= DESC_SINGLE - 2)
        warnings.push_back($sformatf("%s %06h enters at %0d entries while a late request near a wrong-phase strobe leaves its enqueue cycle approximate",
                                     e.frame ? "frame" : "L1ID", e.l1id, used));

      // Frames, and slotted L1As that leave a free entry
      if (e.frame || (!e.busy && used < DESC_ENTRIES - 1)) begin
        if (e.frame && used >= DESC_SINGLE)
          warnings.push_back($sformatf("frame %06h enters at %0d entries in use", e.l1id, used));
        add_entry(enqueue, 0, 0);
        return;
      end

      // A demoted L1A gives its slot back in E
      if (!e.busy) begin
        int at;
        e.busy = 1;
        e.open_pos.delete();
        busy_words(e);
        at = slot_free_cycle.size();
        while (at > 0 && slot_free_cycle[at - 1] > enqueue + 1) at--;
        slot_free_cycle.insert(at, enqueue + 1);
        slot_change_cycle = enqueue;
        if (busy_event_cnt < 65535) busy_event_cnt++;
        demoted++;
      end

      // Busy L1As
      joins = used >= DESC_SINGLE && tail >= 0 && entries[tail].run && !entries[tail].l1id_na &&
              entries[tail].run_next == e.l1id;
      if (used < DESC_SINGLE) begin
        add_entry(enqueue, 0, 0);
      end else if (joins) begin
        join_tail(e);
      end else if (used < DESC_ENTRIES) begin
        add_entry(enqueue, 1, (e.l1id + 1) % L1ID_MOD);
      end else if (tail >= 0 && entries[tail].run) begin
        // No entry left: the L1A joins the tail run anyway and is sent
        // without an L1ID, as is every later member of that run
        busy_words(e);
        join_tail(e);
        entries[$].l1id_na = 1;
        mark_l1id_na(e);
        split_entry(e);
        run_lost = 1;
      end else begin
        warnings.push_back($sformatf("L1ID %06h finds %0d entries in use and no run at the tail", e.l1id, used));
        add_entry(enqueue, 0, 0);
      end
    endfunction

    // A refused run enters at E as one busy L1A that brings all its L1As.
    // Below DESC_SINGLE it is one single busy entry, which no L1A joins.
    function void enter_run(ctc_refused_run run, longint enqueue);
      int  used, tail;
      bit  joins;
      ctc_event e;
      run.entered = 1;
      if (run.events.size() == 0) return;
      while (entries.size() > 0) begin
        longint take;
        take = take_cycle(entries[0]);
        if (take < 0 || take >= enqueue) break;
        if (entries[0].first > 0) offer_cycle.delete(entries[0].first - 1);
        if (entries[0].split > 0) offer_cycle.delete(entries[0].split - 1);
        void'(entries.pop_front());
      end
      used = entries.size();
      tail = used - 1;
      if (used > most_entries) most_entries = used;
      e = run.events[0];
      if (enqueue < loose_until && used >= DESC_SINGLE - 2)
        warnings.push_back($sformatf("refused run from L1ID %06h enters at %0d entries while a late request near a wrong-phase strobe leaves its enqueue cycle approximate",
                                     e.l1id, used));
      foreach (run.events[i]) begin
        run.events[i].enqueue_cycle  = enqueue;
        run.events[i].entries_in_use = used;
      end
      if (used >= DESC_SINGLE) refused_runs_high++;
      joins = used >= DESC_SINGLE && tail >= 0 && entries[tail].run && !entries[tail].l1id_na &&
              entries[tail].run_next == e.l1id;
      if (used < DESC_SINGLE || (!joins && used < DESC_ENTRIES)) begin
        e.ordinal = events_entered;
        add_entry(enqueue, used >= DESC_SINGLE, (e.l1id + 1) % L1ID_MOD);
        for (int i = 1; i < run.events.size(); i++) begin
          run.events[i].ordinal = events_entered;
          join_tail(run.events[i]);
        end
        entries[$].l1id_na = run.l1id_na;
        if (run.l1id_na && run.keep < run.events.size()) split_entry(run.events[run.keep]);
        return;
      end
      if (!joins && !(tail >= 0 && entries[tail].run)) begin
        warnings.push_back($sformatf("refused run from L1ID %06h finds %0d entries in use and no run at the tail",
                                     e.l1id, used));
        return;
      end

      // Joins the tail run, or at the last entry joins it anyway and is
      // sent without an L1ID from its first L1A on
      foreach (run.events[i]) begin
        run.events[i].ordinal = events_entered;
        join_tail(run.events[i]);
        if (!joins) mark_l1id_na(run.events[i]);
      end
      if (run.l1id_na || !joins) entries[$].l1id_na = 1;
      if (!joins) split_entry(run.events[0]);
      else if (run.l1id_na && run.keep < run.events.size()) split_entry(run.events[run.keep]);
      if (!joins) run_lost = 1;
    endfunction

    // The first event without an L1ID of an entry whose earlier events keep
    // theirs takes the entry's descriptor a second time
    function void split_entry(ctc_event e);
      if (entries[$].split >= 0 || e.ordinal <= entries[$].first) return;
      entries[$].split = e.ordinal;
      e.run_form = 2;
    endfunction

    // Header-only words of a busy event: header 0, header 1 of the busy
    // form and the trailer
    function void busy_words(ctc_event e);
      e.words.delete();
      e.words.push_back({WT_HDR0, e.l1id_na, 3'h0, e.l1id_na ? 24'd0 : 24'(e.l1id)});
      e.words.push_back(e.busy_header1);
      e.words.push_back({WT_TRAILER, e.l1id_na ? 12'd0 : 12'(e.l1id), 16'd3});
    endfunction

    function void mark_l1id_na(ctc_event e);
      e.l1id_na = 1;
      e.words[0] = {WT_HDR0, 1'b1, 3'h0, 24'd0};
      e.words[e.words.size() - 1] = {WT_TRAILER, 12'd0, 16'(e.words.size())};
    endfunction

    function void add_entry(longint enqueue, bit run, int run_next);
      ctc_descriptor d;
      d.enqueue  = enqueue;
      d.split    = -1;
      d.first    = events_entered++;
      d.run      = run;
      d.run_next = run_next;
      entries.push_back(d);
    endfunction

    function void join_tail(ctc_event e);
      e.words[1] = e.run_header1;
      e.run_form = 1;
      entries[$].run_next = (e.l1id + 1) % L1ID_MOD;
      events_entered++;
      run_members++;
    endfunction

    // -----------------------------------------------------------------------
    // Frames
    // -----------------------------------------------------------------------
    function void note_history(ref longint cycles[$], ref int values[$], input longint cycle,
                               input int value, input int kept = 1024);
      cycles.push_back(cycle);
      values.push_back(value);
      while (cycles.size() > kept) begin
        void'(cycles.pop_front());
        void'(values.pop_front());
      end
    endfunction

    // Whether a counter held the value at some cycle from lo to hi
    function bit held_between(ref longint cycles[$], ref int values[$], input int value,
                              input longint lo, input longint hi);
      foreach (values[i]) begin
        longint ends;
        ends = (i + 1 < cycles.size()) ? cycles[i + 1] : hi + 1;
        if (values[i] == value && cycles[i] <= hi && ends > lo) return 1;
      end
      return 0;
    endfunction

    function bit r3_pending();
      return r3_queue.size() > 0 || r3_released.size() > 0;
    endfunction

    function bit stream_pending();
      return frame_first >= 0 || stream_closed.size() > 0 || stream_released.size() > 0;
    endfunction

    // Tiling by the BCID of this crossing, then releases at L + 13
    function void stream_step(ctc_settings s);
      if (bcid_of[xing] % FRAME_XINGS == 0) begin
        if (frame_first >= 0) close_frame(xing - 1);
        if (s.stream_en()) frame_first = xing;
      end else if (frame_first >= 0 && xing - frame_first >= FRAME_XINGS) begin
        warnings.push_back($sformatf("frame from crossing %0d runs past four crossings", frame_first));
      end
      while (stream_closed.size() > 0 && stream_closed[0].release_xing <= xing) begin
        ctc_stream_req q;
        q = stream_closed.pop_front();
        q.number = frame_counter;
        q.arrival = xing_cycle + FRAME_ARRIVAL;
        frame_counter = (frame_counter + 1) % L1ID_MOD;
        stream_released.push_back(q);
        add_request(REQ_STREAM, q.release_xing, 0, q.length, 0);
        note_history(number_history_cycle, number_history_value, xing_cycle, frame_counter);
      end
    endfunction

    function void close_frame(longint last);
      ctc_stream_req q;
      q = new();
      q.first        = frame_first;
      q.length       = int'(last - frame_first + 1);
      q.bcid         = bcid(frame_first);
      q.release_xing = last + STREAM_LAG;
      stream_closed.push_back(q);
      if (frames_closed == 0) stream_first_xing = frame_first;
      stream_last_xing = last;
      frames_closed++;
      frame_first = -1;
    endfunction

    function ctc_event build_frame(ctc_stream_req q, bit lost);
      ctc_event  e;
      bit nodata, dbe, sbe, trunc, ovf;
      bit [31:0] blocks[$];
      e = new();
      e.frame        = 1;
      e.enqueue_cycle = -1;
      e.l1id         = q.number;
      e.length       = q.length;
      e.lost_flag    = lost;
      e.trig         = q.first;
      e.first        = q.first;
      e.release_xing = q.release_xing;
      read_blocks(e, q.first, q.length, q.release_xing, blocks, nodata, dbe, sbe, trunc, ovf);
      e.words.push_back({WT_FRAME0, 4'h0, 24'(q.number)});
      e.words.push_back({WT_FRAME1, lost, 1'b0, nodata, dbe, sbe, trunc, ovf, 6'd0, 3'(q.length),
                         12'(q.bcid)});
      foreach (blocks[i]) e.words.push_back(blocks[i]);
      e.words.push_back({WT_TRAILER, 12'(q.number), 16'(e.words.size() + 1)});
      return e;
    endfunction

    // A strobe at a wrong phase and the regular strobe after it. The first
    // starts crossing x and cuts crossing x-1 short to cut cycles; the
    // second starts x+1 and cuts x short. The model steps x with no samples,
    // so its bins of x are a gap that the block never sees. Open edges reach
    // 16 cycles back, so this is called before the model steps x-2.
    function void strobe_between(longint x, int cut);
      cut_len[x - 1] = cut;
      for (longint k = x; k <= x + 1; k++) begin
        wrong_phase_at[k] = 1;
        if (k >= tp_busy_from && k <= tp_busy_until) open_tp(k);
      end
      void_xing[x - 3] = 1;
      void_xing[x - 2] = 1;
      for (longint p = x - 2; p <= x; p++) open_prim[p] = 1;
      open_bin_lo.push_back(BINS * (x - 1) + 4 * (cut - CUT_CYCLES));
      open_bin_hi.push_back(BINS * (x + 1) + 4 * CUT_CYCLES);
      open_gap.push_back(BINS * x);
      open_gap_len.push_back(BINS);
    endfunction

    // A strobe at a wrong phase that starts crossing x, with regular strobes
    // from it. Crossing x-1 is cut short to cut cycles and its bins from
    // 4*cut on never arrive. Called before the model steps x-2.
    function void strobe_cut(longint x, int cut);
      cut_len[x - 1]  = cut;
      cut_from[x - 1] = 4 * cut;
      wrong_phase_at[x] = 1;
      if (x >= tp_busy_from && x <= tp_busy_until) open_tp(x);
      void_xing[x - 3] = 1;
      for (longint p = x - 2; p <= x - 1; p++) open_prim[p] = 1;
      open_bin_lo.push_back(BINS * (x - 1) + 4 * (cut - CUT_CYCLES));
      open_bin_hi.push_back(BINS * x + 4 * CUT_CYCLES);
      open_gap.push_back(BINS * (x - 1) + 4 * cut);
      open_gap_len.push_back(BINS - 4 * cut);
    endfunction

    // A leading edge at absolute bin t that the cut leaves open. The chain
    // of dead times is counted in samples, so it spans the gap's bins when
    // it starts before the gap.
    function bit edge_open(int c, longint t, int dead);
      bit open;
      open = (t <= open_chain[c]);
      foreach (open_bin_lo[i]) begin
        if (t >= open_bin_lo[i] && t < open_bin_hi[i]) open = 1;
        if (open && t < open_gap[i] && t + dead + open_gap_len[i] >= open_gap[i]) dead += open_gap_len[i];
      end
      if (open && t + dead > open_chain[c]) open_chain[c] = t + dead;
      return open;
    endfunction

    // The block may place an open hit one crossing later than the model,
    // because its bins after the first strobe are shifted by up to 36
    function void mark_open(int c, longint a);
      for (longint x = a; x <= a + 1; x++) begin
        if (!open_ch.exists(x)) open_ch[x] = '0;
        open_ch[x][c] = 1'b1;
        open_prim[x] = 1;
      end
    endfunction

    function ctc_record window_record(longint x);
      ctc_record r;
      if (x < 0 || !record.exists(x)) begin
        if (x >= 0) warnings.push_back($sformatf("record %0d read before it was closed", x));
        r = new(x);
        r.nodata = 1;
        r.bcid = 0;
        r.count = 0;
        return r;
      end
      return record[x];
    endfunction

    // Window read of crossing x for an L1A released in crossing r. The
    // record of x+512 overwrites the entry between (x+515, 0) and (x+517, 0),
    // and the read falls within MATCH_LAG crossings of r. A read that may
    // fall on either side of the overwrite is reported.
    function ctc_record level1_read(longint x, longint r, bit count);
      ctc_record stale;
      if (x < 0 || r + MATCH_LAG < x + L1_DEPTH + CLOSE_XINGS) return window_record(x);
      if (r < x + L1_DEPTH + L1_WRITTEN)
        warnings.push_back($sformatf("record %0d read near its overwrite, L1A released in %0d", x, r));
      stale = new(x);
      stale.nodata = 1;
      stale.bcid   = 0;
      stale.count  = 0;
      if (count) l1_stale_cnt = sat16(l1_stale_cnt + 1);
      return stale;
    endfunction

    // Blocks of the records first to first+length-1, read for a request
    // released in crossing r, with the OR of their flags
    function void read_blocks(ctc_event e, longint first, int length, longint r,
                              ref bit [31:0] blocks[$], output bit nodata, output bit dbe,
                              output bit sbe, output bit trunc, output bit ovf);
      nodata = 0; dbe = 0; sbe = 0; trunc = 0; ovf = 0;
      for (int p = 0; p < length; p++) begin
        ctc_record rec;
        e.pos_first[p] = blocks.size();
        if (open_ch.exists(first + p)) e.open_pos.push_back(p);
        rec = level1_read(first + p, r, 1);
        nodata |= rec.nodata;
        dbe    |= rec.dbe;
        if (rec.sbe_words > 0 && !rec.nodata) begin
          sbe = 1;
          l1_sbe_cnt = sat16(l1_sbe_cnt + rec.sbe_words);
        end
        // A double error leaves the crossing word alone, every field 0
        if (rec.dbe && !rec.nodata) begin
          l1_dbe_cnt = sat16(l1_dbe_cnt + rec.dbe_words);
          blocks.push_back({WT_XING, 3'(p), 1'b0, 1'b1, 1'b0, 1'b0, 9'd0, 12'd0});
          continue;
        end
        trunc  |= rec.trunc;
        ovf    |= rec.overflow;
        if (rec.count == 0 && !rec.nodata && !rec.overflow) continue;
        blocks.push_back({WT_XING, 3'(p), rec.nodata, 1'b0, rec.trunc, rec.overflow, 9'(rec.count),
                          12'(rec.bcid)});
        for (int j = 0; j < rec.count && j < REC_SLOTS; j++)
          blocks.push_back({WT_HIT, 3'd0, rec.slot_double[j], 8'(rec.slot_ch[j]), 2'd0,
                            6'(rec.slot_fine[j]), 2'd0, 6'(rec.slot_tot[j])});
        if (rec.trunc)
          for (int j = 0; j < n_ch / 32; j++) blocks.push_back(rec.map[32 * j +: 32]);
      end
      e.pos_first[length] = blocks.size();
    endfunction

    function ctc_event build_event(ctc_l1a cmd, bit busy);
      ctc_event  e;
      ctc_record rt;
      bit nodata, dbe, sbe, trunc, ovf, bcid_na;
      int bcid_t;
      bit [31:0] blocks[$];
      e = new();
      e.l1id = cmd.l1id;
      e.busy = busy;
      e.trig = cmd.trig;
      e.first = cmd.first;
      e.release_xing = cmd.release_xing;
      rt = level1_read(cmd.trig, cmd.release_xing, 0);
      bcid_na = rt.nodata || rt.dbe;
      bcid_t  = bcid_na ? 0 : rt.bcid;
      e.enqueue_cycle = -1;
      e.busy_header1  = {WT_HDR1, 1'b1, bcid_na, 13'd0, 1'b0, 12'(bcid_t)};
      e.run_header1   = {WT_HDR1, 1'b1, 1'b1, 13'd0, 1'b0, 12'd0};
      e.words.push_back({WT_HDR0, 4'h0, cmd.l1id[23:0]});
      if (busy) begin
        e.words.push_back(e.busy_header1);
      end else begin
        read_blocks(e, cmd.first, cmd.win_len, cmd.release_xing, blocks, nodata, dbe, sbe, trunc, ovf);
        e.words.push_back({WT_HDR1, 1'b0, bcid_na, nodata, dbe, sbe, trunc, ovf, 6'd0,
                           3'(cmd.win_len), 12'(bcid_t)});
        foreach (blocks[i]) e.words.push_back(blocks[i]);
      end
      e.words.push_back({WT_TRAILER, cmd.l1id[11:0], 16'(e.words.size() + 1)});
      return e;
    endfunction

    // -----------------------------------------------------------------------
    // Register reads
    // -----------------------------------------------------------------------
    // Returns 1 with the expected value when the read is predictable in a
    // quiet state; 0 when the value depends on timing the model leaves free.
    function bit read_register(bit [15:0] address, output bit [15:0] value);
      ctc_settings s;
      s = cfg.at(xing);
      value = 0;
      if (address[15]) begin
        if (cfg.is_static({1'b0, address[14:0]})) value = s.get({1'b0, address[14:0]});
        return 1;
      end
      if (cfg.is_static(address)) begin
        value = cfg.shadow.get(address);
        return 1;
      end
      case (address)
        A_CHIP_ID:        value = 16'hC7C1;
        A_VERSION:        value = VERSION;
        A_CMD:            value = 0;
        A_CFG_STATUS:     value = {13'd0, cfg.range_err, cfg.commit_refused, cfg.commit_armed};
        A_SCRUB_CNT:      value = sat16(cfg.scrub_cnt);
        A_RANGE_ERR_CNT:  value = sat16(cfg.range_err_cnt);
        A_COMMIT_CNT:     value = sat16(cfg.commit_cnt);
        A_COMMIT_REF_CNT: value = sat16(cfg.commit_refused_cnt);
        A_TIMING_STATUS:  value = {9'd0, r3_mask_err, write_err, frame_dbe, orbit_err, strobe_err, bc_locked,
                                   running};
        A_FRAME_SBE_CNT:  value = sat16(frame_sbe_cnt);
        A_FRAME_DBE_CNT:  value = sat16(frame_dbe_cnt);
        A_WRITE_ERR_CNT:  value = sat16(write_err_cnt);
        A_ORBIT_ERR_CNT:  value = sat16(orbit_err_cnt);
        A_STROBE_ERR_CNT: value = sat16(strobe_err_cnt);
        A_EVCNT_LO:       value = evcnt[15:0];
        A_EVCNT_HI:       value = {8'd0, evcnt[23:16]};
        A_L1_SBE_CNT:     value = sat16(l1_sbe_cnt);
        A_L1_DBE_CNT:     value = sat16(l1_dbe_cnt);
        A_L1_STALE_CNT:   value = sat16(l1_stale_cnt);
        A_BUSY_EVENT_CNT: value = sat16(busy_event_cnt);
        A_TP_IGNORED_CNT: value = sat16(tp_ignored_cnt);
        // Quiet state: no slot taken or freed for as long as a read lasts,
        // since the read samples the register somewhere inside it
        A_READOUT_STATUS: begin
          if (event_queue.size() > 0 || released.size() > 0 || stream_pending() || r3_pending()) return 0;
          if (xing_cycle - slot_change_cycle < SLOT_QUIET) return 0;
          value = {3'd0, 5'(free_slots(xing_cycle)), 3'd0, admit_refused, r3_lost, stream_lost, busy_at(xing_cycle),
                   run_lost};
        end
        // Quiet state: no R3 waiting for its release or its decision
        A_R3_NUM_LO: begin
          if (r3_pending()) return 0;
          value = r3_counter[15:0];
        end
        A_R3_NUM_HI: begin
          if (r3_pending()) return 0;
          value = {8'd0, r3_counter[23:16]};
        end
        A_R3_LOST_CNT: begin
          if (r3_pending()) return 0;
          value = sat16(r3_lost_cnt);
        end
        A_R3_MASK_ERR_CNT: begin
          if (xing_cycle - r3_change_cycle < R3_QUIET) return 0;
          value = sat16(r3_mask_err_cnt);
        end
        // Quiet state: no frame open or waiting
        A_STREAM_LOST_CNT: begin
          if (stream_pending()) return 0;
          value = sat16(stream_lost_cnt);
        end
        A_FRAME_NUM_LO: begin
          if (stream_pending()) return 0;
          value = frame_counter[15:0];
        end
        A_FRAME_NUM_HI: begin
          if (stream_pending()) return 0;
          value = {8'd0, frame_counter[23:16]};
        end
        A_TP_STATUS: begin
          if (xing <= tp_busy_until + 1) return 0;
          value = {14'd0, tp_ignored, 1'b0};
        end
        A_BCID, A_XING: return 0;
        A_DRIFT_STATUS:   value = {15'd0, drift.move_refused};
        A_GAP_SENT_CNT:   value = sat16(drift.sent_cnt);
        A_GAP_SKIP_CNT:   value = sat16(drift.skip_cnt);
        A_GAP_VOID_CNT:   value = sat16(drift.void_cnt);
        A_DRIFT_REJ_CNT:  value = sat16(drift.rej_cnt);
        A_MOVE_APPL_CNT:  value = sat16(drift.applied_cnt);
        A_MOVE_REF_CNT:   value = sat16(drift.refused_cnt);
        A_MOVE_DROP_CNT:  value = sat16(drift.dropped_cnt);
        // Quiet state: unchanged for longer than a read lasts
        A_FAILOVER_STATUS, A_A_MISS_CNT, A_A_SBE_CNT, A_A_DBE_CNT, A_B_MISS_CNT, A_B_SBE_CNT, A_B_DBE_CNT,
        A_SWITCH_CNT, A_SUBST_CNT, A_MISMATCH_CNT: begin
          if (fo_reg_since(address) > xing_cycle - FO_QUIET) return 0;
          value = 16'(fo_reg_value(fo_regs[fo_regs.size() - 1], address));
        end
        default: begin
          if (is_noise_address(address)) return noise_read(address, value);
          if (address >= A_DRIFT_NET && address < A_DRIFT_NET + 256) begin
            if (address - A_DRIFT_NET < n_ch) value = 16'(drift.net[address - A_DRIFT_NET]);
            return 1;
          end
          if (address >= A_DROP_CNT && address < A_DROP_CNT + 16) begin
            if (address - A_DROP_CNT < n_boards) value = sat16(drop_cnt[address - A_DROP_CNT]);
            return 1;
          end
          if (address >= A_SCAN_STATUS && address <= A_SWAP_XING || address >= A_TRIPLE)
            return scan.read(address, xing, xing_cycle, value);
          value = 0;
        end
      endcase
      return 1;
    endfunction

  endclass

endpackage

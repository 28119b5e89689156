// =============================================================================
// tb_cfg.sv : unit test of the configuration unit
// =============================================================================
`include "ctc_defs.vh"

module tb_cfg;

  parameter N_BOARDS = 4;
  parameter int TRAFFIC_CYCLES = 60000;
  // A short run leaves out the scenarios that only exercise the I2C target
  parameter bit SHORT = 1'b0;

  localparam N_CH = 16 * N_BOARDS;
  // Register number of CH_CFG[0] in the shadow word vector
  localparam int R_CH_CFG = 38 + N_BOARDS;
  localparam int DELAY_EDGE = `CTC_CDLY_EDGE;
  localparam int DELAY_DESKEW = `CTC_CDLY_DESKEW;
  localparam int DELAY_COINC = `CTC_CDLY_COINC;
  localparam int DELAY_SCAN = `CTC_CDLY_SCAN;
  // The last group to switch closes the window for held writes
  localparam int DELAY_MAX_12 = DELAY_EDGE > DELAY_DESKEW ? DELAY_EDGE : DELAY_DESKEW;
  localparam int DELAY_MAX_34 = DELAY_COINC > DELAY_SCAN ? DELAY_COINC : DELAY_SCAN;
  localparam int DELAY_MAX = DELAY_MAX_12 > DELAY_MAX_34 ? DELAY_MAX_12 : DELAY_MAX_34;
  localparam int WATCHDOG = 14_000_000;
  // Port cycles from the first cycle with SCL low at the low-byte acknowledge
  // to the cycle the I2C write completes
  localparam int I2C_WRITE_CYCLES = 7;
  // First port cycle after reset in which SDA may fall for a START
  localparam int I2C_FIRST_START = 5;

  // Commit groups
  localparam int G_EDGE = 0;
  localparam int G_DESKEW = 1;
  localparam int G_COINC = 2;
  localparam int G_SCAN = 3;
  localparam int G_NOW = 4;
  localparam int N_GROUPS = 5;

  // ---------------------------------------------------------------------------
  // Clock, reset and device under test
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  logic [            6:0] i2c_addr;
  logic                   scl_master = 1'b1;
  logic                   sda_master = 1'b1;
  wire                    sda_oe;
  wire                    sda_bus = sda_master && !sda_oe;
  logic                   fc_valid_drive = 1'b0;
  logic [           15:0] fc_addr_drive = '0;
  logic [           15:0] fc_data_drive = '0;
  logic                   fc_follow_i2c = 1'b0;
  logic [           15:0] fc_follow_flip = '0;
  logic                   orbit_follow_i2c = 1'b0;
  wire                    wr_valid;
  wire  [           15:0] wr_addr;
  wire  [           15:0] wr_data;
  logic                   run = 1'b0;
  logic                   orbit = 1'b0;
  wire  [       N_CH-1:0] ch_mask;
  wire  [     6*N_CH-1:0] ch_fine;
  wire  [     4*N_CH-1:0] ch_coarse;
  wire  [            5:0] phase;
  wire  [            5:0] dead_time;
  wire  [            3:0] l1a_delay;
  wire  [            3:0] skew_a;
  wire  [            3:0] skew_b;
  wire  [            3:0] skew_sel;
  wire  [ `CTC_LAT_W-1:0] l1_latency;
  wire  [            2:0] win_len;
  wire  [            2:0] win_pre;
  wire  [`CTC_L1ID_W-1:0] ecr_reset;
  wire  [            1:0] road_width;
  wire  [            4:0] busy_threshold;
  wire  [   N_BOARDS-1:0] tp_board_mask;
  wire  [ 6*N_BOARDS-1:0] tp_fine;
  wire  [ 3*N_BOARDS-1:0] tp_coarse;
  wire  [            5:0] tp_width;
  wire  [            7:0] cal_count;
  wire  [            7:0] cal_spacing;
  wire  [            3:0] hist_board;
  wire                    stream_en;
  wire  [            4:0] stream_slots;
  wire                    drift_en;
  wire  [           11:0] gap_bcid;
  wire  [            7:0] drift_period;
  wire  [            4:0] drift_xing;
  wire  [            5:0] drift_target;
  wire  [            2:0] drift_avg;
  wire  [            3:0] drift_thr;
  wire  [            3:0] drift_capture;
  wire                    failover_en;
  wire                    fcmd_primary;
  wire  [            7:0] failover_limit;
  wire  [           11:0] noise_first;
  wire  [           11:0] noise_last;
  wire  [            3:0] noise_period;
  wire  [           15:0] noise_threshold;
  wire                    noise_automask;
  wire  [            8:0] noise_limit;
  wire  [            8:0] r3_latency;
  wire  [            4:0] r3_buffers;
  logic                   mask_ready = 1'b0;
  logic [       N_CH-1:0] mask_new = '0;
  wire                    mask_take;
  wire  [       N_CH-1:0] auto_mask;
  wire                    noise_release;
  logic                   move_ready = 1'b0;
  logic [       N_CH-1:0] move_up = '0;
  logic [       N_CH-1:0] move_dn = '0;
  wire                    move_take;
  wire                    swap;
  wire                    release_cmd;
  wire                    clear;
  wire                    reg_rd;
  wire  [           15:0] reg_addr;
  logic                   reg_ack;
  logic [           15:0] reg_rdata;

  // The fast-command port can follow the I2C engine's own write strobe, so
  // that both sources land in one cycle.
  assign wr_valid = fc_valid_drive || (fc_follow_i2c && dut.u_i2c.m_wr_valid);
  assign wr_addr  = fc_follow_i2c ? dut.u_i2c.m_wr_addr ^ fc_follow_flip : fc_addr_drive;
  assign wr_data  = fc_follow_i2c ? fc_data_drive : fc_data_drive;

  ctc_cfg #(
      .N_BOARDS(N_BOARDS)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .i_i2c_addr       (i2c_addr),
      .i_scl            (scl_master),
      .i_sda            (sda_bus),
      .o_sda_oe         (sda_oe),
      .s_wr_valid       (wr_valid),
      .s_wr_addr        (wr_addr),
      .s_wr_data        (wr_data),
      .i_run            (run),
      .i_orbit          (orbit || (orbit_follow_i2c && dut.u_i2c.m_wr_valid)),
      .o_ch_mask        (ch_mask),
      .o_ch_fine        (ch_fine),
      .o_ch_coarse      (ch_coarse),
      .o_phase          (phase),
      .o_dead_time      (dead_time),
      .o_l1a_delay      (l1a_delay),
      .o_skew_a         (skew_a),
      .o_skew_b         (skew_b),
      .o_skew_sel       (skew_sel),
      .o_l1_latency     (l1_latency),
      .o_win_len        (win_len),
      .o_win_pre        (win_pre),
      .o_ecr_reset      (ecr_reset),
      .o_road_width     (road_width),
      .o_busy_threshold (busy_threshold),
      .o_tp_board_mask  (tp_board_mask),
      .o_tp_fine        (tp_fine),
      .o_tp_coarse      (tp_coarse),
      .o_tp_width       (tp_width),
      .o_cal_count      (cal_count),
      .o_cal_spacing    (cal_spacing),
      .o_hist_board     (hist_board),
      .o_stream_en      (stream_en),
      .o_stream_slots   (stream_slots),
      .o_drift_en       (drift_en),
      .o_gap_bcid       (gap_bcid),
      .o_drift_period   (drift_period),
      .o_drift_xing     (drift_xing),
      .o_drift_target   (drift_target),
      .o_drift_avg      (drift_avg),
      .o_drift_thr      (drift_thr),
      .o_drift_capture  (drift_capture),
      .o_failover_en    (failover_en),
      .o_fcmd_primary   (fcmd_primary),
      .o_failover_limit (failover_limit),
      .o_noise_first    (noise_first),
      .o_noise_last     (noise_last),
      .o_noise_period   (noise_period),
      .o_noise_threshold(noise_threshold),
      .o_noise_automask (noise_automask),
      .o_noise_limit    (noise_limit),
      .o_r3_latency     (r3_latency),
      .o_r3_buffers     (r3_buffers),
      .i_mask_ready     (mask_ready),
      .i_mask_new       (mask_new),
      .o_mask_take      (mask_take),
      .o_auto_mask      (auto_mask),
      .i_move_ready     (move_ready),
      .i_move_up        (move_up),
      .i_move_dn        (move_dn),
      .o_move_take      (move_take),
      .o_swap           (swap),
      .o_release        (release_cmd),
      .o_clear          (clear),
      .o_noise_release  (noise_release),
      .m_reg_rd         (reg_rd),
      .m_reg_addr       (reg_addr),
      .s_reg_ack        (reg_ack),
      .s_reg_rdata      (reg_rdata)
  );

  // ---------------------------------------------------------------------------
  // Bookkeeping
  // ---------------------------------------------------------------------------
  int unsigned cycle = 0;
  int          checks = 0;
  int          errors = 0;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(input string message);
    errors++;
    if (errors <= 20) $error("t=%0t cycle %0d: %s", $time, cycle, message);
  endfunction

  task automatic check16(input string what, input logic [15:0] got, input logic [15:0] want);
    checks++;
    if (got !== want) fail($sformatf("%s: got 0x%04h expected 0x%04h", what, got, want));
  endtask

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $error("TEST FAILED tb_cfg: watchdog after %0d cycles", WATCHDOG);
    $fatal(1);
  end

  // ---------------------------------------------------------------------------
  // Register model
  // ---------------------------------------------------------------------------
  // Written from the register map and the commit rules of the specification.
  int                 static_addrs    [       $];
  logic        [15:0] m_shadow        [int];
  logic        [15:0] m_active        [int];
  logic        [15:0] m_staged        [int];
  int unsigned        m_range_cnt;
  int unsigned        m_commit_cnt;
  int unsigned        m_refused_cnt;
  int unsigned        m_scrub_cnt;
  bit                 m_range_flag;
  bit                 m_refused_flag;
  bit                 m_armed;
  bit                 m_parity_bad    [int];
  int unsigned        m_load_err_cnt;
  bit                 m_load_err_flag;
  int unsigned        groups_skipped;
  int                 m_take_cycle;
  bit                 m_switching;
  bit                 m_group_due     [N_GROUPS];
  int                 m_group_cycle   [N_GROUPS];
  bit                 m_group_staged  [N_GROUPS];
  int                 group_delay     [N_GROUPS];
  int unsigned        want_swap;
  int unsigned        want_release;
  int unsigned        want_clear;
  int unsigned        seen_swap;
  int unsigned        seen_release;
  int unsigned        seen_clear;
  int unsigned        commits_taken;
  int unsigned        commits_refused;
  int unsigned        held_writes;

  // Drift moves
  bit                 m_written       [int];
  int                 m_net           [int];
  int unsigned        m_applied_cnt;
  int unsigned        m_move_ref_cnt;
  int unsigned        m_dropped_cnt;
  bit                 m_move_ref_flag;
  bit                 m_move_due;
  bit          [N_CH-1:0] m_take_up;
  bit          [N_CH-1:0] m_take_dn;
  bit          [N_CH-1:0] m_take_drop;
  int                 m_move_staged   [int];
  int unsigned        moves_applied;
  int unsigned        moves_refused;
  int unsigned        moves_dropped;

  // Automatic mask
  logic        [N_CH-1:0] m_auto;
  logic        [N_CH-1:0] m_pending;
  logic        [N_CH-1:0] m_auto_staged;
  bit                 m_auto_due;
  int unsigned        want_noise_release;
  int unsigned        seen_noise_release;
  int unsigned        masks_taken;
  int unsigned        mask_clear_writes;

  typedef struct {
    logic [15:0] addr;
    logic [15:0] data;
    bit          i2c;
  } write_t;

  write_t m_held        [$];
  write_t i2c_sent      [$];
  int     i2c_sent_cycle[$];

  function automatic bit is_static(input int addr);
    return (addr >= 'h10 && addr <= 'h2F) || (addr >= 'h40 && addr <= 'h45) ||
        (addr >= 'h30 && addr < 'h30 + N_BOARDS) || (addr >= 'h100 && addr < 'h100 + N_CH);
  endfunction

  function automatic logic [15:0] reset_value(input int addr);
    case (addr)
      'h11: return 16'd4;
      'h15: return 16'hC;
      'h16: return 16'd400;
      'h17: return 16'h0013;
      'h1A: return 16'd1;
      'h1B: return 16'd2;
      'h1C: return 16'((1 << N_BOARDS) - 1);
      'h1D: return 16'd8;
      'h1E: return 16'd1;
      'h1F: return 16'd16;
      'h22: return 16'd8;
      'h24: return 16'd3500;
      'h25: return 16'd1;
      'h26: return 16'd10;
      'h28: return 16'd2;
      'h29: return 16'd1;
      'h2A: return 16'd4;
      'h2B: return 16'd1;
      'h2D: return 16'd16;
      'h2E: return 16'd400;
      'h2F: return 16'd8;
      'h40: return 16'd3444;
      'h41: return 16'd3546;
      'h42: return 16'd4;
      'h43: return 16'd100;
      'h45: return 16'd16;
      default: return 16'd0;
    endcase
  endfunction

  // Legal range of each field: accept is 0 for a refused write
  task automatic legalize(input int addr, input logic [15:0] data, output bit accept,
                          output bit range_err, output logic [15:0] value);
    int length;
    int window_pre;
    accept    = 1'b1;
    range_err = 1'b0;
    value     = 16'd0;
    if (addr >= 'h100) begin
      value = {data[15], 3'd0, data[11:8], 2'd0, data[5:0]};
      if (data[5:0] > 39) begin
        accept = 0;
        range_err = 1;
      end
    end else if (addr >= 'h30 && addr < 'h40) begin
      value = {5'd0, data[10:8], 2'd0, data[5:0]};
      if (data[5:0] > 39) begin
        accept = 0;
        range_err = 1;
      end
    end else begin
      case (addr)
        'h10: begin
          value = {10'd0, data[5:0]};
          if (data[5:0] > 39) begin
            accept = 0;
            range_err = 1;
          end
        end
        'h11: value = {10'd0, data[5:0]};
        'h12, 'h13, 'h14, 'h15, 'h20: value = {12'd0, data[3:0]};
        'h16: begin
          value = {7'd0, data[8:0]};
          if (data[8:0] < 16) value = 16;
          if (data[8:0] > 480) value = 480;
          range_err = value != {7'd0, data[8:0]};
        end
        'h17: begin
          length = data[2:0];
          window_pre = data[6:4];
          if (length < 1) length = 1;
          if (length > 5) length = 5;
          if (window_pre > length - 1) window_pre = length - 1;
          value = 16'((window_pre << 4) | length);
          range_err = (length != data[2:0]) || (window_pre != data[6:4]);
        end
        'h18: value = data;
        'h19: value = {8'd0, data[7:0]};
        'h1A: begin
          value = {14'd0, data[1:0]};
          if (data[1:0] > 2) begin
            value = 2;
            range_err = 1;
          end
        end
        'h1B: begin
          value = {11'd0, data[4:0]};
          if (data[4:0] > 16) begin
            value = 16;
            range_err = 1;
          end
        end
        'h1C: value = data & 16'((1 << N_BOARDS) - 1);
        'h1D: begin
          value = {10'd0, data[5:0]};
          if (data[5:0] == 0) begin
            value = 1;
            range_err = 1;
          end
        end
        'h1E, 'h1F: begin
          value = {8'd0, data[7:0]};
          if (data[7:0] == 0) begin
            value = 1;
            range_err = 1;
          end
        end
        'h21: value = {15'd0, data[0]};
        'h22: begin
          value = {11'd0, data[4:0]};
          if (data[4:0] > 16) begin
            value = 16;
            range_err = 1;
          end
        end
        'h23: value = {15'd0, data[0]};
        'h24: begin
          value = {4'd0, data[11:0]};
          if (data[11:0] < 3444) value = 3444;
          if (data[11:0] > 3563) value = 3563;
          range_err = value != {4'd0, data[11:0]};
        end
        'h25: begin
          value = {8'd0, data[7:0]};
          if (data[7:0] == 0) begin
            value = 1;
            range_err = 1;
          end
        end
        'h26: value = {11'd0, data[4:0]};
        'h27: begin
          value = {10'd0, data[5:0]};
          if (data[5:0] > 39) begin
            accept = 0;
            range_err = 1;
          end
        end
        'h28: begin
          value = {13'd0, data[2:0]};
          if (data[2:0] > 4) begin
            value = 4;
            range_err = 1;
          end
        end
        'h29: begin
          value = {12'd0, data[3:0]};
          if (data[3:0] == 0) begin
            value = 1;
            range_err = 1;
          end
        end
        'h2A: value = {12'd0, data[3:0]};
        'h2B, 'h2C: value = {15'd0, data[0]};
        'h2D: begin
          value = {8'd0, data[7:0]};
          if (data[7:0] == 0) begin
            value = 1;
            range_err = 1;
          end
        end
        'h2E: begin
          value = {7'd0, data[8:0]};
          if (data[8:0] < 16) value = 16;
          if (data[8:0] > 480) value = 480;
          range_err = value != {7'd0, data[8:0]};
        end
        'h2F: begin
          value = {11'd0, data[4:0]};
          if (data[4:0] < 1) value = 1;
          if (data[4:0] > 16) value = 16;
          range_err = value != {11'd0, data[4:0]};
        end
        'h40, 'h41: begin
          value = {4'd0, data[11:0]};
          if (data[11:0] > 3546) begin
            value = 3546;
            range_err = 1;
          end
        end
        'h42: begin
          value = {12'd0, data[3:0]};
          if (data[3:0] > 12) begin
            value = 12;
            range_err = 1;
          end
        end
        'h43: value = data;
        'h44: value = {15'd0, data[0]};
        'h45: begin
          value = {7'd0, data[8:0]};
          if (data[8:0] > 256) begin
            value = 256;
            range_err = 1;
          end
        end
        default: accept = 0;
      endcase
    end
  endtask

  function automatic logic [15:0] group_mask(input int addr, input int group);
    if (addr >= 'h100) begin
      if (group == G_EDGE) return 16'h8000;
      if (group == G_DESKEW) return 16'h7FFF;
      return 16'h0000;
    end
    case (addr)
      'h10: return (group == G_DESKEW) ? 16'hFFFF : 16'h0;
      'h11: return (group == G_EDGE) ? 16'hFFFF : 16'h0;
      'h1A: return (group == G_COINC) ? 16'hFFFF : 16'h0;
      'h20: return (group == G_SCAN) ? 16'hFFFF : 16'h0;
      default: return (group == G_NOW) ? 16'hFFFF : 16'h0;
    endcase
  endfunction

  // Registers checked for each group at its load
  function automatic bit group_bad(input int group);
    foreach (m_parity_bad[addr]) begin
      case (group)
        G_EDGE:   if (addr >= 'h100 || addr == 'h11) return 1;
        G_DESKEW: if (addr >= 'h100 || addr == 'h10) return 1;
        G_COINC:  if (addr == 'h1A) return 1;
        G_SCAN:   if (addr == 'h20) return 1;
        default:  return 1;
      endcase
    end
    return 0;
  endfunction

  // Register and word bit of a position in the shadow vector, in the field
  // order of the configuration vector
  function automatic void shadow_field(input int position, output int addr, output int word_bit);
    int base;
    int index;
    int offsets[38] = '{0, 6, 12, 16, 20, 24, 28, 37, 40, 43, 59, 67, 69, 74, 80, 88, 96, 100, 101,
                        106, 107, 119, 127, 132, 138, 141, 145, 149, 150, 151,
                        159, 171, 183, 187, 203, 204, 213, 222};
    int widths[38] = '{6, 6, 4, 4, 4, 4, 9, 3, 3, 16, 8, 2, 5, 6, 8, 8, 4, 1, 5,
                       1, 12, 8, 5, 6, 3, 4, 4, 1, 1, 8, 12, 12, 4, 16, 1, 9, 9, 5};
    int addrs[38] = '{'h10, 'h11, 'h12, 'h13, 'h14, 'h15, 'h16, 'h17, 'h17, 'h18, 'h19, 'h1A,
                      'h1B, 'h1D, 'h1E, 'h1F, 'h20, 'h21, 'h22,
                      'h23, 'h24, 'h25, 'h26, 'h27, 'h28, 'h29, 'h2A, 'h2B, 'h2C, 'h2D,
                      'h40, 'h41, 'h42, 'h43, 'h44, 'h45, 'h2E, 'h2F};
    int shifts[38] = '{0, 0, 0, 0, 0, 0, 0, 0, 4, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0,
                       0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
    for (int field = 0; field < 38; field++) begin
      if (position >= offsets[field] && position < offsets[field] + widths[field]) begin
        addr     = addrs[field];
        word_bit = shifts[field] + position - offsets[field];
        return;
      end
    end
    base = 227;
    if (position < base + N_BOARDS) begin
      addr     = 'h1C;
      word_bit = position - base;
      return;
    end
    base += N_BOARDS;
    if (position < base + 6 * N_BOARDS) begin
      index    = (position - base) / 6;
      addr     = 'h30 + index;
      word_bit = (position - base) % 6;
      return;
    end
    base += 6 * N_BOARDS;
    if (position < base + 3 * N_BOARDS) begin
      index    = (position - base) / 3;
      addr     = 'h30 + index;
      word_bit = 8 + (position - base) % 3;
      return;
    end
    base += 3 * N_BOARDS;
    if (position < base + N_CH) begin
      addr     = 'h100 + position - base;
      word_bit = 15;
      return;
    end
    base += N_CH;
    if (position < base + 6 * N_CH) begin
      addr     = 'h100 + (position - base) / 6;
      word_bit = (position - base) % 6;
      return;
    end
    base += 6 * N_CH;
    addr     = 'h100 + (position - base) / 4;
    word_bit = 8 + (position - base) % 4;
  endfunction

  task automatic model_reset();
    foreach (static_addrs[index]) begin
      m_shadow[static_addrs[index]] = reset_value(static_addrs[index]);
      m_active[static_addrs[index]] = reset_value(static_addrs[index]);
    end
    m_range_cnt    = 0;
    m_commit_cnt   = 0;
    m_refused_cnt  = 0;
    m_scrub_cnt    = 0;
    m_range_flag   = 0;
    m_refused_flag = 0;
    m_armed        = 0;
    m_switching    = 0;
    m_parity_bad.delete();
    m_load_err_cnt  = 0;
    m_load_err_flag = 0;
    foreach (m_group_due[group]) begin
      m_group_due[group]    = 0;
      m_group_staged[group] = 0;
    end
    m_written.delete();
    m_move_staged.delete();
    for (int channel = 0; channel < N_CH; channel++) m_net[channel] = 0;
    m_applied_cnt   = 0;
    m_move_ref_cnt  = 0;
    m_dropped_cnt   = 0;
    m_move_ref_flag = 0;
    m_move_due      = 0;
    m_auto     = '0;
    m_pending  = '0;
    m_auto_due = 0;
    m_held.delete();
    i2c_sent.delete();
    i2c_sent_cycle.delete();
    read_expect.delete();
  endtask

  function automatic int saturate(input int unsigned value);
    return (value > 16'hFFFF) ? 16'hFFFF : value;
  endfunction

  // One write reaching the register space
  bit cycle_swap;
  bit cycle_release;
  bit cycle_clear;
  bit cycle_noise_release;

  task automatic model_apply(input write_t write);
    bit          accept;
    bit          range_err;
    logic [15:0] value;
    if (is_static(write.addr)) begin
      legalize(write.addr, write.data, accept, range_err, value);
      if (accept) begin
        m_shadow[write.addr] = value;
        if (write.addr >= 'h100) m_written[write.addr] = 1;
        if (m_parity_bad.exists(write.addr)) m_parity_bad.delete(write.addr);
      end
      if (range_err) begin
        m_range_cnt  = saturate(m_range_cnt + 1);
        m_range_flag = 1;
      end
    end else if (write.addr == `CTC_A_CMD) begin
      if (write.data[`CTC_CMD_COMMIT]) m_armed = 1;
      if (write.data[`CTC_CMD_SWAP]) cycle_swap = 1;
      if (write.data[`CTC_CMD_RELEASE]) cycle_release = 1;
      if (write.data[`CTC_CMD_CLEAR]) cycle_clear = 1;
      if (write.data[`CTC_CMD_NOISE_RELEASE]) cycle_noise_release = 1;
    end else if (write.addr >= `CTC_A_AUTO_MASK && write.addr < `CTC_A_AUTO_MASK + N_BOARDS) begin
      // A clear request, acting at the first boundary whose load comes after it
      m_pending[16*(write.addr-`CTC_A_AUTO_MASK)+:16] |= write.data;
      mask_clear_writes++;
    end
  endtask

  function automatic logic [15:0] status_word(input int addr);
    case (addr)
      0: return `CTC_CHIP_ID;
      1: return 16'h0150;
      3: return {12'd0, m_load_err_flag, m_range_flag, m_refused_flag, m_armed};
      4: return m_scrub_cnt;
      5: return m_range_cnt;
      6: return m_commit_cnt;
      7: return m_refused_cnt;
      8: return m_load_err_cnt;
      default: return 16'd0;
    endcase
  endfunction

  // Remote units answer all but every fifth address
  function automatic bit remote_answers(input logic [15:0] addr);
    return (addr % 5) != 2;
  endfunction

  function automatic logic [15:0] remote_value(input logic [15:0] addr);
    return 16'(addr * 16'h9E37) ^ 16'h1234;
  endfunction

  function automatic logic [15:0] read_value(input logic [15:0] addr);
    int offset;
    offset = addr[14:0];
    if (addr[15]) return is_static(offset) ? m_active[offset] : 16'd0;
    if (addr < 16) return status_word(addr);
    if (addr < 'h200) return is_static(addr) ? m_shadow[addr] : 16'd0;
    if (addr == `CTC_A_DRIFT_STATUS) return {15'd0, m_move_ref_flag};
    if (addr == `CTC_A_MOVE_APPL_CNT) return m_applied_cnt;
    if (addr == `CTC_A_MOVE_REF_CNT) return m_move_ref_cnt;
    if (addr == `CTC_A_MOVE_DROP_CNT) return m_dropped_cnt;
    if (addr >= `CTC_A_AUTO_MASK && addr < `CTC_A_AUTO_MASK + 16) begin
      offset = addr - `CTC_A_AUTO_MASK;
      return (offset < N_BOARDS) ? m_auto[16*offset+:16] : 16'd0;
    end
    if (addr >= `CTC_A_DRIFT_NET && addr < `CTC_A_DRIFT_NET + 'h100) begin
      offset = addr - `CTC_A_DRIFT_NET;
      return (offset < N_CH) ? 16'(m_net[offset]) : 16'd0;
    end
    return remote_answers(addr) ? remote_value(addr) : 16'd0;
  endfunction

  // ---------------------------------------------------------------------------
  // Model step, once per cycle
  // ---------------------------------------------------------------------------
  typedef struct {
    logic [15:0] addr;
    logic [15:0] value;
  } read_t;

  read_t        read_expect              [$];
  logic  [15:0] read_pending_addr;
  bit           read_pending;
  bit           clear_pending;

  // Channel outputs are compared in every cycle near a boundary and in every
  // eighth cycle elsewhere; the checker's stability assertions cover the rest.
  int           last_orbit_cycle = -1000;

  task automatic compare_outputs();
    if (dut.i_orbit) last_orbit_cycle = cycle;
    for (int channel = 0; channel < N_CH; channel++) begin
      logic [15:0] word;
      if (cycle > last_orbit_cycle + DELAY_MAX + 4 && cycle % 8 != 0) break;
      word = m_active['h100+channel];
      checks++;
      if (ch_mask[channel] !== (word[15] | m_auto[channel]) ||
          auto_mask[channel] !== m_auto[channel] || ch_fine[6*channel+:6] !== word[5:0] ||
          ch_coarse[4*channel+:4] !== word[11:8]) begin
        fail($sformatf(
             "channel %0d active outputs %b%b/%0d/%0d expected 0x%04h, auto mask %b",
             channel,
             ch_mask[channel],
             auto_mask[channel],
             ch_fine[6*channel+:6],
             ch_coarse[4*channel+:4],
             word,
             m_auto[channel]
             ));
      end
    end
    for (int board = 0; board < N_BOARDS; board++) begin
      logic [15:0] word;
      word = m_active['h30+board];
      checks++;
      if (tp_fine[6*board+:6] !== word[5:0] || tp_coarse[3*board+:3] !== word[10:8]) begin
        fail($sformatf("board %0d test-pulse delay expected 0x%04h", board, word));
      end
    end
    check16("PHASE", {10'd0, phase}, m_active['h10]);
    check16("DEAD_TIME", {10'd0, dead_time}, m_active['h11]);
    check16("L1A_DELAY", {12'd0, l1a_delay}, m_active['h12]);
    check16("SKEW_A", {12'd0, skew_a}, m_active['h13]);
    check16("SKEW_B", {12'd0, skew_b}, m_active['h14]);
    check16("SKEW_SEL", {12'd0, skew_sel}, m_active['h15]);
    check16("L1_LATENCY", {7'd0, l1_latency}, m_active['h16]);
    check16("WINDOW", {9'd0, win_pre, 1'b0, win_len}, m_active['h17]);
    check16("ECR_RESET_LO", ecr_reset[15:0], m_active['h18]);
    check16("ECR_RESET_HI", {8'd0, ecr_reset[23:16]}, m_active['h19]);
    check16("ROAD_WIDTH", {14'd0, road_width}, m_active['h1A]);
    check16("BUSY_THRESHOLD", {11'd0, busy_threshold}, m_active['h1B]);
    check16("TP_BOARD_MASK", 16'(tp_board_mask), m_active['h1C]);
    check16("TP_WIDTH", {10'd0, tp_width}, m_active['h1D]);
    check16("CAL_COUNT", {8'd0, cal_count}, m_active['h1E]);
    check16("CAL_SPACING", {8'd0, cal_spacing}, m_active['h1F]);
    check16("HIST_BOARD", {12'd0, hist_board}, m_active['h20]);
    check16("STREAM_EN", {15'd0, stream_en}, m_active['h21]);
    check16("STREAM_SLOTS", {11'd0, stream_slots}, m_active['h22]);
    check16("DRIFT_EN", {15'd0, drift_en}, m_active['h23]);
    check16("GAP_BCID", {4'd0, gap_bcid}, m_active['h24]);
    check16("DRIFT_PERIOD", {8'd0, drift_period}, m_active['h25]);
    check16("DRIFT_XING", {11'd0, drift_xing}, m_active['h26]);
    check16("DRIFT_TARGET", {10'd0, drift_target}, m_active['h27]);
    check16("DRIFT_AVG", {13'd0, drift_avg}, m_active['h28]);
    check16("DRIFT_THRESHOLD", {12'd0, drift_thr}, m_active['h29]);
    check16("DRIFT_CAPTURE", {12'd0, drift_capture}, m_active['h2A]);
    check16("FAILOVER_EN", {15'd0, failover_en}, m_active['h2B]);
    check16("FCMD_PRIMARY", {15'd0, fcmd_primary}, m_active['h2C]);
    check16("FAILOVER_LIMIT", {8'd0, failover_limit}, m_active['h2D]);
    check16("R3_LATENCY", {7'd0, r3_latency}, m_active['h2E]);
    check16("R3_BUFFERS", {11'd0, r3_buffers}, m_active['h2F]);
    check16("NOISE_FIRST", {4'd0, noise_first}, m_active['h40]);
    check16("NOISE_LAST", {4'd0, noise_last}, m_active['h41]);
    check16("NOISE_PERIOD", {12'd0, noise_period}, m_active['h42]);
    check16("NOISE_THRESHOLD", noise_threshold, m_active['h43]);
    check16("NOISE_AUTOMASK", {15'd0, noise_automask}, m_active['h44]);
    check16("NOISE_MASK_LIMIT", {7'd0, noise_limit}, m_active['h45]);
  endtask

  // Moves taken in the previous cycle, on the offsets the deskew group loads
  // in this one
  task automatic model_moves();
    bit deskew_now;
    deskew_now = m_group_staged[G_DESKEW];
    for (int channel = 0; channel < N_CH; channel++) begin
      int          addr;
      logic [15:0] base;
      int          bin;
      bit          up;
      addr = 'h100 + channel;
      if (!(m_take_up[channel] || m_take_dn[channel])) continue;
      if (m_take_drop[channel]) begin
        m_dropped_cnt = saturate(m_dropped_cnt + 1);
        moves_dropped++;
        continue;
      end
      up   = m_take_up[channel];
      base = deskew_now ? m_shadow[addr] : m_active[addr];
      // Offsets as one bin count, 40 bins a crossing
      bin  = 40 * base[11:8] + base[5:0] + (up ? 1 : -1);
      if (bin < 0 || bin > 40 * 16 - 1) begin
        m_move_ref_cnt  = saturate(m_move_ref_cnt + 1);
        m_move_ref_flag = 1;
        moves_refused++;
        continue;
      end
      m_shadow[addr] = {base[15], 3'd0, 4'(bin / 40), 2'd0, 6'(bin % 40)};
      if (m_parity_bad.exists(addr)) m_parity_bad.delete(addr);
      m_move_staged[addr] = m_shadow[addr];
      m_applied_cnt = saturate(m_applied_cnt + 1);
      moves_applied++;
      if (up && m_net[channel] < 127) m_net[channel]++;
      if (!up && m_net[channel] > -128) m_net[channel]--;
    end
  endtask

  always @(negedge clk) begin
    if (!rst_n) begin
      model_reset();
      read_pending  = 0;
      clear_pending = 0;
    end else begin
      bit     take;
      bit     hold;
      bit     move_now;
      bit     apply_now;
      write_t write;
      write_t i2c_write;
      write_t fc_write;
      bit     have_i2c;
      bit     have_fc;

      // Groups loaded in the previous cycle become visible in this one
      for (int group = 0; group < N_GROUPS; group++) begin
        if (m_group_staged[group]) begin
          foreach (static_addrs[index]) begin
            int          addr;
            logic [15:0] mask;
            addr = static_addrs[index];
            mask = group_mask(addr, group);
            if (mask != 0) m_active[addr] = (m_active[addr] & ~mask) | (m_staged[addr] & mask);
          end
          m_group_staged[group] = 0;
        end
      end
      // Moved offsets of the previous cycle, over any group load
      foreach (m_move_staged[addr]) begin
        m_active[addr] = (m_active[addr] & ~16'h0F3F) | (16'(m_move_staged[addr]) & 16'h0F3F);
      end
      m_move_staged.delete();
      if (m_auto_due) begin
        m_auto     = m_auto_staged;
        m_auto_due = 0;
      end
      if (m_switching && cycle > m_take_cycle + DELAY_MAX) m_switching = 0;

      compare_outputs();

      // Local reads sample the registers one cycle after the request
      if (read_pending) begin
        read_t entry;
        entry.addr  = read_pending_addr;
        entry.value = read_value(read_pending_addr);
        read_expect.push_back(entry);
        read_pending = 0;
      end
      if (dut.u_i2c.m_rd_valid) begin
        read_pending      = 1;
        read_pending_addr = dut.u_i2c.m_rd_addr;
      end

      // Counters cleared by a command of the previous cycle
      if (clear_pending) begin
        m_range_cnt    = 0;
        m_commit_cnt   = 0;
        m_refused_cnt  = 0;
        m_scrub_cnt    = 0;
        m_range_flag   = 0;
        m_refused_flag = 0;
        m_load_err_cnt  = 0;
        m_load_err_flag = 0;
        m_applied_cnt   = 0;
        m_move_ref_cnt  = 0;
        m_dropped_cnt   = 0;
        m_move_ref_flag = 0;
        clear_pending  = 0;
      end

      // Moves are taken with the written bits before the commit clears them
      move_now = dut.i_run && dut.i_orbit && move_ready;
      checks++;
      if (move_take !== move_now) fail($sformatf("move take %b expected %b", move_take, move_now));
      apply_now = m_move_due;
      m_move_due = 0;
      if (move_now) begin
        m_move_due = 1;
        m_take_up  = move_up;
        m_take_dn  = move_dn;
        for (int channel = 0; channel < N_CH; channel++) begin
          m_take_drop[channel] = (move_up[channel] || move_dn[channel]) &&
              (m_written.exists('h100 + channel) || m_parity_bad.exists('h100 + channel));
        end
      end

      // AUTO_MASK loads at every boundary, clears first, then the new bits.
      // The clears restart with the writes of the load cycle.
      checks++;
      if (mask_take !== (dut.i_run && dut.i_orbit && mask_ready))
        fail($sformatf("mask take %b expected %b", mask_take, dut.i_run && dut.i_orbit && mask_ready));
      if (dut.i_run && dut.i_orbit) begin
        m_auto_staged = (m_auto & ~m_pending) | (mask_ready ? mask_new : '0);
        m_auto_due    = 1;
        m_pending     = '0;
        if (mask_ready) masks_taken++;
      end

      // Boundary decision on the request state before this cycle's writes
      take = dut.i_run && dut.i_orbit && m_armed && !m_switching;
      hold = m_switching || move_now;
      if (take) begin
        m_armed = 0;
        if (m_parity_bad.size() > 0) begin
          m_refused_cnt  = saturate(m_refused_cnt + 1);
          m_refused_flag = 1;
          commits_refused++;
        end else begin
          m_commit_cnt   = saturate(m_commit_cnt + 1);
          m_refused_flag = 0;
          if (m_shadow['h23][0] && !m_active['h23][0]) begin
            for (int channel = 0; channel < N_CH; channel++) m_net[channel] = 0;
          end
          m_take_cycle   = cycle;
          m_switching    = DELAY_MAX > 0;
          hold           = 1;
          foreach (group_delay[group]) begin
            m_group_due[group]   = 1;
            m_group_cycle[group] = cycle + group_delay[group];
          end
          commits_taken++;
        end
      end

      // Each group loads the shadow of its load cycle, if its check passes
      for (int group = 0; group < N_GROUPS; group++) begin
        if (m_group_due[group] && m_group_cycle[group] == cycle) begin
          if (group_bad(group)) begin
            m_load_err_cnt  = saturate(m_load_err_cnt + 1);
            m_load_err_flag = 1;
            groups_skipped++;
          end else begin
            foreach (static_addrs[index]) begin
              int          addr;
              logic [15:0] mask;
              addr = static_addrs[index];
              mask = group_mask(addr, group);
              if (mask != 0) m_staged[addr] = m_shadow[addr];
            end
            m_group_staged[group] = 1;
            // Channels count as written until a deskew group loads
            if (group == G_DESKEW) m_written.delete();
          end
          m_group_due[group] = 0;
        end
      end

      if (apply_now) model_moves();

      // Writes of this cycle
      have_i2c = 0;
      have_fc  = 0;
      if (dut.u_i2c.m_wr_valid) begin
        if (i2c_sent.size() == 0) begin
          fail("I2C write with no write on the bus");
        end else begin
          int fall_cycle;
          i2c_write  = i2c_sent.pop_front();
          fall_cycle = i2c_sent_cycle.pop_front();
          checks++;
          if (cycle != fall_cycle + I2C_WRITE_CYCLES)
            fail($sformatf(
                 "I2C write completed %0d cycles after the SCL fall, expected %0d",
                 cycle - fall_cycle,
                 I2C_WRITE_CYCLES
                 ));
          checks++;
          if (dut.u_i2c.m_wr_addr !== i2c_write.addr || dut.u_i2c.m_wr_data !== i2c_write.data)
            fail($sformatf(
                 "I2C write 0x%04h=0x%04h expected 0x%04h=0x%04h",
                 dut.u_i2c.m_wr_addr,
                 dut.u_i2c.m_wr_data,
                 i2c_write.addr,
                 i2c_write.data
                 ));
          have_i2c = 1;
        end
      end
      if (i2c_sent.size() > 0 && cycle > i2c_sent_cycle[0] + I2C_WRITE_CYCLES) begin
        fail("I2C write not completed at its acknowledge");
        i2c_sent.pop_front();
        void'(i2c_sent_cycle.pop_front());
      end
      if (wr_valid) begin
        fc_write.addr = wr_addr;
        fc_write.data = wr_data;
        fc_write.i2c  = 0;
        have_fc       = 1;
      end

      cycle_swap          = 0;
      cycle_release       = 0;
      cycle_clear         = 0;
      cycle_noise_release = 0;

      // Parked writes leave first once the window closes
      if (!hold) begin
        while (m_held.size() > 0) model_apply(m_held.pop_front());
      end
      if (have_i2c) begin
        if (hold && is_static(i2c_write.addr)) begin
          m_held.push_back(i2c_write);
          held_writes++;
        end else model_apply(i2c_write);
      end
      if (have_fc) begin
        if (hold && is_static(fc_write.addr)) begin
          m_held.push_back(fc_write);
          held_writes++;
        end else model_apply(fc_write);
      end

      if (cycle_swap) want_swap++;
      if (cycle_release) want_release++;
      if (cycle_noise_release) want_noise_release++;
      if (cycle_clear) begin
        want_clear++;
        clear_pending = 1;
      end
    end
  end

  // Command pulses
  always @(posedge clk) begin
    if (rst_n) begin
      if (swap) seen_swap++;
      if (release_cmd) seen_release++;
      if (clear) seen_clear++;
      if (noise_release) seen_noise_release++;
    end
  end

  // ---------------------------------------------------------------------------
  // Drift tracker
  // ---------------------------------------------------------------------------
  // Moves stay offered until taken, and are cleared in the cycle after
  always @(posedge clk) begin
    if (!rst_n || move_take) begin
      move_ready <= 1'b0;
      move_up    <= '0;
      move_dn    <= '0;
    end
  end

  // Up and down on one channel never come together
  task automatic offer_moves(input logic [N_CH-1:0] up, input logic [N_CH-1:0] dn);
    @(posedge clk);
    #1;
    move_ready = 1'b1;
    move_up    = up;
    move_dn    = dn & ~up;
  endtask

  // ---------------------------------------------------------------------------
  // Noise monitor
  // ---------------------------------------------------------------------------
  // A mask decision stays offered until taken, and is withdrawn in the cycle
  // after
  always @(posedge clk) begin
    if (!rst_n || mask_take) begin
      mask_ready <= 1'b0;
      mask_new   <= '0;
    end
  end

  task automatic offer_mask(input logic [N_CH-1:0] bits);
    @(posedge clk);
    #1;
    mask_ready = 1'b1;
    mask_new   = bits;
  endtask

  // ---------------------------------------------------------------------------
  // Remote units on the read bus
  // ---------------------------------------------------------------------------
  int          remote_wait;
  logic [15:0] remote_addr;
  int          remote_reads;
  int          remote_timeouts;

  always @(posedge clk) begin
    if (!rst_n) begin
      remote_wait <= 0;
      reg_ack     <= 1'b0;
      reg_rdata   <= 16'd0;
    end else begin
      reg_ack   <= 1'b0;
      reg_rdata <= 16'd0;
      if (reg_rd) begin
        remote_reads++;
        if (reg_addr < 'h200 || reg_addr[15] || reg_addr == `CTC_A_DRIFT_STATUS ||
            (reg_addr >= `CTC_A_MOVE_APPL_CNT && reg_addr <= `CTC_A_MOVE_DROP_CNT) ||
            reg_addr[15:8] == 8'h03 || reg_addr[15:4] == 12'h028)
          fail($sformatf("bus read of local 0x%04h", reg_addr));
        if (remote_answers(reg_addr)) begin
          int latency;
          latency = $urandom_range(1, `CTC_REG_TIMEOUT - 1);
          remote_addr = reg_addr;
          if (latency == 1) begin
            reg_ack   <= 1'b1;
            reg_rdata <= remote_value(reg_addr);
          end else remote_wait <= latency - 1;
        end else remote_timeouts++;
      end else if (remote_wait > 0) begin
        remote_wait <= remote_wait - 1;
        if (remote_wait == 1) begin
          reg_ack   <= 1'b1;
          reg_rdata <= remote_value(remote_addr);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // I2C master
  // ---------------------------------------------------------------------------
  // Pins change 3 time units after a clock edge, as an asynchronous source
  // would. One bit takes at least 401 cycles (1 MHz at 400.8 MHz), with the
  // data hold after SCL falls drawn from 0 cycles up.
  bit bus_dead;
  bit dead_at_sample;
  int i2c_pointer;
  int nacks_seen;
  int acks_seen;
  bit i2c_active;

  task automatic tick(input int count);
    repeat (count) @(posedge clk);
    #3;
  endtask

  // Glitches of one or two cycles on either line must not pass the filter
  int glitches;

  task automatic glitch_scl(input bit level);
    scl_master = level;
    tick($urandom_range(1, 2));
    scl_master = !level;
    glitches++;
  endtask

  // One process clocks every bit of the master. The coverage build copies a
  // task body into each of its calls, and the bit timing nested in the byte
  // and transfer tasks grew that build to over a million lines.
  bit   bit_drive;
  bit   bit_sampled;
  event bit_start;
  event bit_end;

  always begin
    @(bit_start);
    bit_cycle(bit_drive, bit_sampled);
    ->bit_end;
  end

  task automatic clock_bit(input bit drive, output bit sampled);
    bit_drive = drive;
    ->bit_start;
    @(bit_end);
    sampled = bit_sampled;
  endtask

  task automatic bit_cycle(input bit drive, output bit sampled);
    int low;
    int high;
    int hold;
    low  = 201 + $urandom_range(0, 40);
    high = 200 + $urandom_range(0, 20);
    hold = $urandom_range(0, 3) == 0 ? 0 : $urandom_range(1, 30);
    if (hold > 0) tick(hold);
    sda_master = drive;
    if ($urandom_range(0, 7) == 0) begin
      tick(low / 2 - hold);
      glitch_scl(1'b1);
      tick(low - low / 2 - 2);
    end else begin
      tick(low - hold);
    end
    scl_master = 1'b1;
    tick(high / 4);
    case ($urandom_range(
        0, 7
    ))
      0: glitch_scl(1'b0);
      1: begin
        sda_master = !drive;
        tick($urandom_range(1, 2));
        sda_master = drive;
        glitches++;
      end
      default: tick(1);
    endcase
    tick(high / 4);
    sampled = sda_bus;
    dead_at_sample = bus_dead;
    tick(high - 2 * (high / 4) - 3);
    scl_master = 1'b0;
  endtask

  task automatic bus_start();
    if (scl_master) begin
      sda_master = 1'b0;
      tick(150);
      scl_master = 1'b0;
    end else begin
      tick(40);
      sda_master = 1'b1;
      tick(180);
      scl_master = 1'b1;
      tick(120);
      sda_master = 1'b0;
      tick(120);
      scl_master = 1'b0;
    end
  endtask

  task automatic bus_stop();
    tick(30);
    sda_master = 1'b0;
    tick(180);
    scl_master = 1'b1;
    tick(120);
    sda_master = 1'b1;
    tick(220);
  endtask

  // Returns 1 on an acknowledge. A write's low byte is handed to the model
  // when its acknowledge bit starts.
  task automatic write_byte(input logic [7:0] value, input bit expect_ack, input bit last_of_word,
                            input logic [15:0] addr, input logic [15:0] data, output bit ack);
    bit sampled;
    for (int index = 7; index >= 0; index--) clock_bit(value[index], sampled);
    if (last_of_word && expect_ack && !bus_dead) begin
      write_t write;
      write.addr = addr;
      write.data = data;
      write.i2c  = 1;
      i2c_sent.push_back(write);
      i2c_sent_cycle.push_back(cycle);
    end
    clock_bit(1'b1, sampled);
    ack = !sampled;
    if (ack) acks_seen++;
    else nacks_seen++;
    checks++;
    if (ack != (expect_ack && !dead_at_sample)) begin
      fail(
          $sformatf(
          "I2C byte 0x%02h: acknowledge %0b expected %0b", value, ack, expect_ack && !dead_at_sample
          ));
    end
  endtask

  task automatic read_byte(input bit master_ack, output logic [7:0] value);
    bit sampled;
    for (int index = 7; index >= 0; index--) begin
      clock_bit(1'b1, sampled);
      value[index] = sampled;
    end
    clock_bit(!master_ack, sampled);
  endtask

  // Write transaction: pointer, then words; an odd trailing byte when asked
  task automatic i2c_write(input logic [6:0] device, input int pointer, input logic [15:0] words[$],
                           input bit trailing_byte = 0, input bit unseen_start = 0);
    bit ack;
    bit expect_ack;
    i2c_active = 1;
    expect_ack = (device == i2c_addr) && !unseen_start;
    bus_start();
    write_byte({device, 1'b0}, expect_ack, 0, 0, 0, ack);
    write_byte(pointer[15:8], expect_ack, 0, 0, 0, ack);
    write_byte(pointer[7:0], expect_ack, 0, 0, 0, ack);
    foreach (words[index]) begin
      logic [15:0] addr;
      addr = 16'(pointer + index);
      write_byte(words[index][15:8], expect_ack, 0, 0, 0, ack);
      write_byte(words[index][7:0], expect_ack, 1, addr, words[index], ack);
    end
    if (trailing_byte) write_byte(8'hA5, expect_ack, 0, 0, 0, ack);
    bus_stop();
    if (expect_ack && !bus_dead) i2c_pointer = 16'(pointer + words.size());
    i2c_active = 0;
  endtask

  // Read transaction, with a pointer phase and a repeated START when pointer
  // is not negative. Every word is compared with the model's value at the
  // cycle the target sampled it.
  task automatic i2c_read(input int pointer, input int count, output logic [15:0] words[$]);
    bit         ack;
    logic [7:0] high_byte;
    logic [7:0] low_byte;
    int         addr;
    i2c_active = 1;
    words.delete();
    bus_start();
    if (pointer >= 0) begin
      write_byte({i2c_addr, 1'b0}, 1, 0, 0, 0, ack);
      write_byte(pointer[15:8], 1, 0, 0, 0, ack);
      write_byte(pointer[7:0], 1, 0, 0, 0, ack);
      i2c_pointer = pointer;
      bus_start();
    end
    write_byte({i2c_addr, 1'b1}, 1, 0, 0, 0, ack);
    addr = i2c_pointer;
    for (int index = 0; index < count; index++) begin
      read_t entry;
      read_byte(1'b1, high_byte);
      read_byte(index != count - 1, low_byte);
      words.push_back({high_byte, low_byte});
      if (read_expect.size() == 0) begin
        fail($sformatf("I2C read of 0x%04h: the target never sampled it", addr));
      end else begin
        entry = read_expect.pop_front();
        check16($sformatf("I2C read address"), entry.addr, 16'(addr));
        check16($sformatf("I2C read of 0x%04h", addr), {high_byte, low_byte}, entry.value);
      end
      addr = 16'(addr + 1);
    end
    bus_stop();
    // The prefetch of the word after the last one is never sent
    tick(10);
    if (read_expect.size() != 1) begin
      fail($sformatf("%0d prefetched words left after a read", read_expect.size()));
    end else begin
      read_t entry;
      entry = read_expect.pop_front();
      check16("prefetch address", entry.addr, 16'(addr));
    end
    i2c_pointer = addr;
    i2c_active  = 0;
  endtask

  // Read one word and compare it with the model when the target samples it
  task automatic read_check(input int pointer, input int count = 1);
    logic [15:0] words[$];
    i2c_read(pointer, count, words);
  endtask

  // Target must only move SDA while SCL is low
  int   scl_high_cycles;
  logic sda_oe_last;
  logic reset_last;
  always @(posedge clk) begin
    scl_high_cycles <= scl_master ? scl_high_cycles + 1 : 0;
    sda_oe_last     <= sda_oe;
    reset_last      <= !rst_n;
    if (scl_high_cycles > 20 && sda_oe !== sda_oe_last && rst_n && !reset_last)
      fail("target moved SDA while SCL was high");
    // The reset is synchronous, so SDA is released one cycle into it
    if (!rst_n && reset_last && sda_oe) fail("target drives SDA in reset");
  end

  // Every SDA change of the target must come SDA_HOLD_FIRST to SDA_VALID_LAST
  // cycles after the first cycle that samples SCL low. A fall counts when four
  // low samples follow four high ones, as in the target's filter, so the SCL
  // glitches are no falls.
  localparam int SDA_HOLD_FIRST = 121;
  localparam int SDA_VALID_LAST = 180;
  localparam int FILTER_SAMPLES = 4;

  bit          scl_sample_last;
  int          scl_run;
  int unsigned scl_run_start;
  bit          scl_filtered;
  bit          scl_fall_seen;
  int unsigned scl_fall_cycle;
  int          sda_changes;
  int          sda_delay_min = 1 << 30;
  int          sda_delay_max;

  always @(posedge clk) begin
    if (!rst_n) begin
      scl_run       <= 0;
      scl_filtered  <= 1'b0;
      scl_fall_seen <= 1'b0;
    end else begin
      int run;
      run = (scl_run > 0 && scl_master == scl_sample_last) ? scl_run + 1 : 1;
      scl_run <= run;
      if (run == 1) scl_run_start <= cycle;
      if (run == FILTER_SAMPLES && scl_master != scl_filtered) begin
        scl_filtered <= scl_master;
        if (!scl_master) begin
          scl_fall_seen  <= 1'b1;
          scl_fall_cycle <= scl_run_start;
        end
      end
      if (sda_oe !== sda_oe_last && !reset_last) begin
        int delay;
        delay = scl_fall_seen ? int'(cycle - scl_fall_cycle) : -1;
        sda_changes++;
        if (delay < sda_delay_min) sda_delay_min = delay;
        if (delay > sda_delay_max) sda_delay_max = delay;
        if (delay < SDA_HOLD_FIRST || delay > SDA_VALID_LAST)
          fail($sformatf("SDA moved %0d cycles after SCL was sampled low, outside %0d to %0d",
                         delay, SDA_HOLD_FIRST, SDA_VALID_LAST));
      end
    end
    scl_sample_last <= scl_master;
  end

  // ---------------------------------------------------------------------------
  // Fast-command writes, boundaries and upsets
  // ---------------------------------------------------------------------------
  task automatic fc_write(input logic [15:0] addr, input logic [15:0] data);
    @(posedge clk);
    #1;
    fc_valid_drive = 1'b1;
    fc_addr_drive  = addr;
    fc_data_drive  = data;
    @(posedge clk);
    #1;
    fc_valid_drive = 1'b0;
  endtask

  // Boundary: i_orbit high for one cycle, starting at the next clock edge
  task automatic boundary();
    @(posedge clk);
    #1;
    orbit = 1'b1;
    @(posedge clk);
    #1;
    orbit = 1'b0;
  endtask

  task automatic idle(input int count);
    repeat (count) @(posedge clk);
  endtask

  // Write one FC command a given number of cycles relative to a boundary
  task automatic fc_around_boundary(input int offset, input logic [15:0] addr,
                                    input logic [15:0] data);
    @(posedge clk);
    #1;
    for (int index = -20; index <= 20; index++) begin
      orbit          = index == 0;
      fc_valid_drive = index == offset;
      fc_addr_drive  = addr;
      fc_data_drive  = data;
      @(posedge clk);
      #1;
    end
    orbit          = 1'b0;
    fc_valid_drive = 1'b0;
  endtask

  int shadow_width;
  int copy_width;

  task automatic upset_copy();
    upset_copy_bit($urandom_range(0, 2), $urandom_range(0, copy_width - 1));
  endtask

  // One bit of one copy (0 to 2) inverted, then the copies compared a cycle later
  task automatic upset_copy_bit(input int which, input int position);
    @(posedge clk);
    #2;
    case (which)
      0: dut.u_copy_a.copy_reg[position] = !dut.u_copy_a.copy_reg[position];
      1: dut.u_copy_b.copy_reg[position] = !dut.u_copy_b.copy_reg[position];
      default: dut.u_copy_c.copy_reg[position] = !dut.u_copy_c.copy_reg[position];
    endcase
    m_scrub_cnt = saturate(m_scrub_cnt + 1);
    @(posedge clk);
    #2;
    checks++;
    if (dut.u_copy_a.copy_reg !== dut.u_copy_b.copy_reg ||
        dut.u_copy_b.copy_reg !== dut.u_copy_c.copy_reg)
      fail("copies still differ one cycle after an upset");
  endtask

  // Bits of one automatic mask copy inverted in the current cycle. The scrub
  // counts each 16-bit register once per cycle, over all three copies.
  int mask_upset_cycle = -1;
  bit mask_upset_words[int];

  task automatic upset_mask_now(input int which, input int list[$]);
    if (cycle != mask_upset_cycle) mask_upset_words.delete();
    mask_upset_cycle = cycle;
    foreach (list[index]) begin
      case (which)
        0: dut.u_automask.u_am_copy_a.copy_reg[list[index]] =
            !dut.u_automask.u_am_copy_a.copy_reg[list[index]];
        1: dut.u_automask.u_am_copy_b.copy_reg[list[index]] =
            !dut.u_automask.u_am_copy_b.copy_reg[list[index]];
        default: dut.u_automask.u_am_copy_c.copy_reg[list[index]] =
            !dut.u_automask.u_am_copy_c.copy_reg[list[index]];
      endcase
      if (!mask_upset_words.exists(list[index] / 16)) begin
        mask_upset_words[list[index]/16] = 1;
        m_scrub_cnt = saturate(m_scrub_cnt + 1);
      end
    end
  endtask

  task automatic check_mask_copies(input string what);
    checks++;
    if (dut.u_automask.u_am_copy_a.copy_reg !== dut.u_automask.u_am_copy_b.copy_reg ||
        dut.u_automask.u_am_copy_b.copy_reg !== dut.u_automask.u_am_copy_c.copy_reg)
      fail($sformatf("automatic mask copies differ %s", what));
  endtask

  // An upset in the shadow, in the current cycle when now is set
  task automatic flip_shadow(input int position, input bit now = 0);
    int addr;
    int word_bit;
    if (!now) begin
      @(posedge clk);
      #2;
    end
    shadow_field(position, addr, word_bit);
    dut.u_regs.shadow_reg[position] = !dut.u_regs.shadow_reg[position];
    m_shadow[addr][word_bit] = !m_shadow[addr][word_bit];
    if (m_parity_bad.exists(addr)) m_parity_bad.delete(addr);
    else m_parity_bad[addr] = 1;
  endtask

  function automatic logic [15:0] random_value(input int addr);
    // Mostly legal values, with the edges of every range
    case ($urandom_range(
        0, 5
    ))
      0: return 16'hFFFF;
      1: return 16'h0000;
      2:
      return 16'($urandom_range(
          0, 39
      )) | 16'($urandom_range(
          0, 15
      ) << 8) | 16'($urandom_range(
          0, 1
      ) << 15);
      default: return 16'($urandom);
    endcase
  endfunction

  function automatic int random_static();
    return static_addrs[$urandom_range(0, static_addrs.size()-1)];
  endfunction

  task automatic check_status();
    idle(20);
    read_check(0, 9);
  endtask

  task automatic apply_reset(input int count);
    @(posedge clk);
    #1;
    rst_n = 1'b0;
    i2c_pointer = 0;
    repeat (count) @(posedge clk);
    #1;
    rst_n = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------
  // Reset is released at the start of this task. A fast-command write lands
  // in the first cycle after it, and an I2C START at the earliest cycle the
  // idle rule allows.
  task automatic scenario_first_cycle();
    logic [15:0] words[$];
    @(posedge clk);
    #1;
    rst_n          = 1'b1;
    fc_valid_drive = 1'b1;
    fc_addr_drive  = `CTC_A_ECR_RESET_LO;
    fc_data_drive  = 16'hBEEF;
    fork
      begin
        @(posedge clk);
        #1;
        fc_valid_drive = 1'b0;
      end
      begin
        words = '{16'd20, 16'd3};
        tick(I2C_FIRST_START - 1);
        i2c_write(i2c_addr, `CTC_A_TP_WIDTH, words);
      end
    join
  endtask

  // Reset with the bus pins held at a level, returning in the first cycle
  // after reset at the time the master moves its pins
  task automatic reset_with_bus(input bit scl, input bit sda);
    @(posedge clk);
    #1;
    rst_n       = 1'b0;
    scl_master  = scl;
    sda_master  = sda;
    i2c_pointer = 0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    #2;
  endtask

  task automatic scenario_reset_bus();
    logic [15:0] words[$];
    bit          ack;
    int          addr;
    $display("tb_cfg: cycle %0d: reset released with the bus in each state", cycle);
    for (int state = 0; state < 4; state++) begin
      bit scl;
      bit sda;
      scl = state[1];
      sda = state[0];

      // The bus state at reset is no START, so an address byte clocked from
      // the first cycle on is not acknowledged
      reset_with_bus(scl, sda);
      scl_master = 1'b0;
      write_byte({i2c_addr, 1'b0}, 0, 0, 0, 0, ack);
      write_byte(8'h00, 0, 0, 0, 0, ack);
      bus_stop();

      // SDA falling in the cycle before the earliest allowed one is no START
      reset_with_bus(scl, sda);
      scl_master = 1'b1;
      sda_master = 1'b1;
      tick(I2C_FIRST_START - 2);
      words = '{16'h0005};
      i2c_write(i2c_addr, 'h12, words, 0, 1);

      // A real access with the bus idle from the first cycle and SDA falling
      // in the earliest allowed cycle
      reset_with_bus(scl, sda);
      scl_master = 1'b1;
      sda_master = 1'b1;
      tick(I2C_FIRST_START - 1);
      addr  = 'h100 + state;
      words = '{16'h0800 | 16'(state + 30), 16'h0007};
      i2c_write(i2c_addr, addr, words);
      read_check(addr, 2);
      read_check(`CTC_A_CFG_STATUS, 1);
    end
  endtask

  // Shadow position of a bit of a register word
  function automatic int shadow_position(input int addr, input int word_bit);
    for (int position = 0; position < shadow_width; position++) begin
      int field_addr;
      int field_bit;
      shadow_field(position, field_addr, field_bit);
      if (field_addr == addr && field_bit == word_bit) return position;
    end
    fail($sformatf("no shadow bit for 0x%04h[%0d]", addr, word_bit));
    return 0;
  endfunction

  // An upset in the shadow after the commit was accepted and before, at or
  // after the load of the group that holds the bit
  task automatic scenario_window_upset();
    int cases_addr   [9] = '{'h100, 'h100, 'h1A, 'h20, 'h16, 'h10, 'h100, 'h22, 'h21};
    int cases_bit    [9] = '{2, 9, 0, 1, 3, 0, 15, 2, 0};
    int cases_delay  [9] = '{
        DELAY_DESKEW, DELAY_DESKEW + 1, DELAY_COINC, DELAY_SCAN, 1, 0, 1, 1, 0
    };
    int cases_skips  [9] = '{1, 0, 1, 1, 0, 0, 1, 0, 0};
    bit cases_refused[9] = '{0, 0, 0, 0, 0, 1, 0, 0, 1};
    $display("tb_cfg: cycle %0d: shadow upsets inside the commit window", cycle);
    foreach (cases_addr[round]) begin
      int          position;
      int unsigned skips_before;
      int unsigned refused_before;
      int          channel;
      logic [15:0] mended;
      channel = $urandom_range(0, N_CH - 1);
      if (cases_addr[round] == 'h100) cases_addr[round] = 'h100 + channel;

      // New values in every group
      fc_write('h10, 16'($urandom_range(0, 39)));
      fc_write('h11, 16'($urandom_range(0, 63)));
      fc_write('h16, 16'($urandom_range(16, 480)));
      fc_write('h1A, 16'((m_active['h1A] + 1) % 3));
      fc_write('h20, 16'((m_active['h20] + 1) % 16));
      fc_write('h21, 16'(!m_active['h21][0]));
      fc_write('h22, 16'((m_active['h22] + 5) % 17));
      fc_write(16'('h100 + channel), 16'(m_active['h100+channel] ^ 16'h8301) & 16'h8F1F);
      fc_write(`CTC_A_CMD, 16'h0001);
      idle(5);
      position       = shadow_position(cases_addr[round], cases_bit[round]);
      skips_before   = groups_skipped;
      refused_before = commits_refused;

      // Take cycle, then the upset a given number of cycles into the window
      @(posedge clk);
      #1;
      orbit = 1'b1;
      if (cases_delay[round] == 0) begin
        #1;
        flip_shadow(position, 1);
      end
      @(posedge clk);
      #1;
      orbit = 1'b0;
      if (cases_delay[round] > 0) begin
        repeat (cases_delay[round] - 1) @(posedge clk);
        #1;
        flip_shadow(position, 1);
      end
      idle(DELAY_MAX + 10);
      checks++;
      if (groups_skipped - skips_before != cases_skips[round] ||
          commits_refused - refused_before != 32'(cases_refused[round]))
        fail($sformatf(
             "upset 0x%04h[%0d] at +%0d: %0d groups skipped, %0d refused",
             cases_addr[round],
             cases_bit[round],
             cases_delay[round],
             groups_skipped - skips_before,
             commits_refused - refused_before
             ));
      read_check(`CTC_A_CFG_STATUS, 6);
      read_check(16'h8000 | 16'(cases_addr[round]), 1);
      read_check(cases_addr[round], 1);

      // The upset refuses the next commit until the register is written
      fc_write(`CTC_A_CMD, 16'h0001);
      boundary();
      idle(DELAY_MAX + 10);
      mended = m_shadow[cases_addr[round]];
      mended[cases_bit[round]] = !mended[cases_bit[round]];
      fc_write(16'(cases_addr[round]), mended);
      fc_write(`CTC_A_CMD, 16'h0001);
      boundary();
      idle(DELAY_MAX + 10);
      read_check(`CTC_A_CFG_STATUS, 6);
    end
    fc_write(`CTC_A_CMD, 16'h0008);
  endtask

  task automatic scenario_basic();
    logic [15:0] words[$];
    $display("tb_cfg: cycle %0d: I2C writes, reads, auto-increment, repeated start", cycle);
    words.delete();
    for (int index = 0; index < 19; index++) words.push_back(random_value('h10 + index));
    i2c_write(i2c_addr, 'h10, words);
    words = '{16'h8123, 16'h0F27, 16'hFFFF};
    i2c_write(i2c_addr, 'h100 + N_CH - 2, words);
    read_check('h0, 24);
    read_check('h2E, 4);
    read_check('h100 + N_CH - 3, 6);
    // Read without a pointer phase continues from the pointer
    read_check(-1, 3);
    read_check('h8010, 19);
    read_check('hFFFE, 3);
  endtask

  task automatic scenario_protocol();
    logic [15:0] words[$];
    $display("tb_cfg: cycle %0d: foreign address, trailing byte, early NACK", cycle);
    words = '{16'h0021};
    i2c_write(i2c_addr ^ 7'h01, 'h10, words);
    i2c_write(i2c_addr ^ 7'h40, 'h11, words);
    words = '{16'h0011, 16'h0022};
    i2c_write(i2c_addr, 'h12, words, 1);
    read_check('h10, 6);
    read_check('h30, N_BOARDS);
  endtask

  task automatic scenario_remote();
    $display("tb_cfg: cycle %0d: register read bus", cycle);
    read_check('h0200, 12);
    read_check('h0400, 4);
    read_check('h023E, 12);
    read_check('h0300 + N_CH - 2, 4);
    read_check('h1000, 3);
    read_check('h7FFE, 2);
    read_check('h4123, 5);
  endtask

  // Each pattern is written to every static register and committed, so the
  // legal value of every field reaches the active outputs.
  task automatic scenario_ranges();
    logic [15:0] words[$];
    logic [15:0] patterns[$];
    $display("tb_cfg: cycle %0d: clamps and refusals", cycle);
    patterns = '{
        16'hFFFF,
        16'h0000,
        16'h0028,
        16'h0027,
        16'h0076,
        16'h0052,
        16'd481,
        16'd15,
        16'd17,
        16'h0003,
        16'h0107,
        16'h0060,
        16'd480,
        16'd16,
        16'd3443,
        16'd3444,
        16'd3563,
        16'd3564,
        16'h0005,
        16'h0004
    };
    foreach (patterns[pattern]) begin
      foreach (static_addrs[index]) begin
        fc_write(16'(static_addrs[index]), patterns[pattern]);
        if ($urandom_range(0, 3) == 0) fc_write(16'(static_addrs[index]), random_value(0));
      end
      fc_write(`CTC_A_CMD, 16'h0001);
      boundary();
      idle(DELAY_MAX + 5);
    end
    words = '{16'h0027, 16'h0000, 16'h0003, 16'h0001};
    i2c_write(i2c_addr, 'h10, words);
    read_check('h10, 19);
    check_status();
  endtask

  task automatic scenario_commit();
    $display("tb_cfg: cycle %0d: commit at the boundary and group switch cycles", cycle);
    for (int round = 0; round < 3; round++) begin
      repeat (40) fc_write(16'(random_static()), random_value(0));
      // A fast-command commit two cycles before the boundary takes it
      fc_write(`CTC_A_CMD, 16'h0001);
      boundary();
      idle(DELAY_MAX + 20);
    end
    read_check('h8010, 19);
    read_check('h8100 + $urandom_range(0, N_CH - 8), 8);
    check_status();
  endtask

  task automatic scenario_boundary_writes();
    $display("tb_cfg: cycle %0d: writes and commits next to the boundary", cycle);
    for (int offset = -3; offset <= DELAY_MAX + 3; offset++) begin
      if (offset > 6 && offset < DELAY_MAX - 3 && offset % 7 != 0) continue;
      fc_write(`CTC_A_CMD, 16'h0001);
      idle(5);
      fc_around_boundary(offset, 16'h100 + 16'($urandom_range(0, N_CH - 1)), 16'($urandom_range(
                         0, 39)) | 16'h8300);
      idle(DELAY_MAX + 5);
    end
    // A commit requested in the boundary cycle waits for the next one
    fc_around_boundary(0, `CTC_A_CMD, 16'h0001);
    idle(DELAY_MAX + 5);
    fc_write('h10, 16'd7);
    boundary();
    idle(DELAY_MAX + 5);
    // A boundary during the switch of an earlier commit takes nothing
    fc_write(`CTC_A_CMD, 16'h0001);
    boundary();
    idle(3);
    fc_write('h1A, 16'((m_active['h1A] + 1) % 3));
    fc_write(`CTC_A_CMD, 16'h0001);
    idle(10);
    boundary();
    idle(DELAY_MAX + 10);
    read_check(`CTC_A_CFG_STATUS, 1);
    boundary();
    idle(DELAY_MAX + 10);
    // No commit without the time base running
    fc_write('h1A, 16'd2);
    fc_write(`CTC_A_CMD, 16'h0001);
    run = 1'b0;
    boundary();
    run = 1'b1;
    idle(DELAY_MAX + 10);
    boundary();
    idle(DELAY_MAX + 10);
    check_status();
  endtask

  task automatic scenario_i2c_boundary();
    logic [15:0] words[$];
    $display("tb_cfg: cycle %0d: I2C writes next to the boundary", cycle);
    for (int round = 0; round < 6; round++) begin
      fc_write(`CTC_A_CMD, 16'h0001);
      words = '{16'($urandom_range(0, 39)), 16'h0F00 | 16'($urandom_range(0, 39))};
      fork
        i2c_write(i2c_addr, 'h100 + round, words);
        case (round)
          // Boundary in the cycle the first write lands
          0: begin
            orbit_follow_i2c = 1'b1;
            @(posedge clk iff dut.u_i2c.m_wr_valid);
            #1;
            orbit_follow_i2c = 1'b0;
          end
          // Boundary in the cycle after it
          1: begin
            @(posedge clk iff dut.u_i2c.m_wr_valid);
            #1;
            orbit = 1'b1;
            @(posedge clk);
            #1;
            orbit = 1'b0;
          end
          // Write landing inside the switch window
          2, 3: begin
            wait (i2c_sent.size() > 0);
            if (round == 3) idle(1);
            boundary();
          end
          // Both sources parked on one register, the fast-command one last
          4: begin
            wait (i2c_sent.size() > 0);
            boundary();
            idle(30);
            fc_write(16'h100 + 16'(round), 16'h0A00 | 16'($urandom_range(0, 39)));
          end
          // Both parked, the I2C one last
          default: begin
            wait (i2c_sent.size() > 0);
            idle(1);
            fork
              boundary();
              begin
                idle(1);
                fc_write(16'h100 + 16'(round), 16'h0B00 | 16'($urandom_range(0, 39)));
              end
            join
          end
        endcase
      join
      idle(DELAY_MAX + 10);
      read_check('h100 + round, 2);
      read_check('h8100 + round, 2);
    end
  endtask

  task automatic scenario_same_cycle();
    logic [15:0] words[$];
    $display("tb_cfg: cycle %0d: both write sources in one cycle", cycle);
    for (int round = 0; round < 4; round++) begin
      int addr;
      addr = random_static();
      fc_data_drive = random_value(addr);
      fc_follow_i2c = 1'b1;
      words = '{random_value(addr)};
      i2c_write(i2c_addr, addr, words);
      fc_follow_i2c = 1'b0;
      read_check(addr, 1);
    end
    // Commands from both sources in one cycle
    fc_data_drive = 16'h0006;
    fc_follow_i2c = 1'b1;
    words = '{16'h0002};
    i2c_write(i2c_addr, `CTC_A_CMD, words);
    fc_follow_i2c = 1'b0;
  endtask

  task automatic scenario_parity();
    $display("tb_cfg: cycle %0d: commit refused on a shadow parity error", cycle);
    for (int round = 0; round < 3; round++) begin
      int position;
      position = $urandom_range(0, shadow_width - 1);
      repeat (10) fc_write(16'(random_static()), random_value(0));
      flip_shadow(position);
      fc_write(`CTC_A_CMD, 16'h0001);
      idle(10);
      boundary();
      idle(DELAY_MAX + 10);
      check_status();
      flip_shadow(position);
      fc_write(`CTC_A_CMD, 16'h0001);
      idle(10);
      boundary();
      idle(DELAY_MAX + 10);
      check_status();
    end
    // A flipped parity bit is refused as well
    dut.u_regs.parity_reg[0] = !dut.u_regs.parity_reg[0];
    m_parity_bad['h10] = 1;
    fc_write(`CTC_A_CMD, 16'h0001);
    idle(10);
    boundary();
    idle(DELAY_MAX + 10);
    dut.u_regs.parity_reg[0] = !dut.u_regs.parity_reg[0];
    m_parity_bad.delete('h10);
    check_status();
  endtask

  task automatic scenario_upsets();
    $display("tb_cfg: cycle %0d: single-bit upsets in the active copies", cycle);
    for (int round = 0; round < 40; round++) begin
      upset_copy();
      idle($urandom_range(1, 30));
    end
    check_status();
  endtask

  task automatic scenario_commands();
    $display("tb_cfg: cycle %0d: swap, release and clear", cycle);
    fc_write(`CTC_A_CMD, 16'h0002);
    fc_write(`CTC_A_CMD, 16'h0004);
    fc_write(`CTC_A_CMD, 16'h0006);
    fc_write(`CTC_A_CMD, 16'h0010);
    fc_write(`CTC_A_CMD, 16'h0014);
    read_check(0, 9);
    fc_write(`CTC_A_CMD, 16'h0008);
    check_status();
    fc_write(`CTC_A_CMD, 16'h001F);
    idle(5);
    boundary();
    idle(DELAY_MAX + 10);
    check_status();
  endtask

  // Boundary with the streaming outputs checked in (B, 0) and (B, 0) + 1
  task automatic stream_boundary(input logic [15:0] en_before, input logic [15:0] slots_before,
                                 input logic [15:0] en_after, input logic [15:0] slots_after);
    @(posedge clk);
    #1;
    orbit = 1'b1;
    #1;
    check16("STREAM_EN output in (B, 0)", {15'd0, stream_en}, en_before);
    check16("STREAM_SLOTS output in (B, 0)", {11'd0, stream_slots}, slots_before);
    @(posedge clk);
    #1;
    orbit = 1'b0;
    check16("STREAM_EN output in (B, 0) + 1", {15'd0, stream_en}, en_after);
    check16("STREAM_SLOTS output in (B, 0) + 1", {11'd0, stream_slots}, slots_after);
    idle(DELAY_MAX + 5);
  endtask

  // Shadow and active words of both streaming registers
  task automatic stream_read_check(input string what, input logic [15:0] en_shadow,
                                   input logic [15:0] slots_shadow, input logic [15:0] en_active,
                                   input logic [15:0] slots_active);
    logic [15:0] words[$];
    i2c_read(`CTC_A_STREAM_EN, 2, words);
    check16({"STREAM_EN ", what}, words[0], en_shadow);
    check16({"STREAM_SLOTS ", what}, words[1], slots_shadow);
    i2c_read('h8000 | `CTC_A_STREAM_EN, 2, words);
    check16({"ACTIVE STREAM_EN ", what}, words[0], en_active);
    check16({"ACTIVE STREAM_SLOTS ", what}, words[1], slots_active);
  endtask

  task automatic scenario_stream();
    logic [15:0] words         [$];
    logic [15:0] en_data       [6] = '{16'hFFFE, 16'h0001, 16'hFFFF, 16'h8002, 16'h0001, 16'h0000};
    logic [15:0] slots_data    [6] = '{16'd16, 16'd17, 16'h001F, 16'hFFE0, 16'h8005, 16'd0};
    logic [15:0] en_shadow;
    logic [15:0] slots_shadow;
    logic [15:0] en_active;
    logic [15:0] slots_active;
    logic [15:0] count_before;
    int          range_errors;
    int          position;
    bit          accept;
    bit          range_err;
    $display("tb_cfg: cycle %0d: streaming registers", cycle);

    // Reset values
    apply_reset(3);
    idle(10);
    en_active    = reset_value('h21);
    slots_active = reset_value('h22);
    check16("STREAM_EN output after reset", {15'd0, stream_en}, en_active);
    check16("STREAM_SLOTS output after reset", {11'd0, stream_slots}, slots_active);
    stream_read_check("after reset", en_active, slots_active, en_active, slots_active);
    read_check('h20, 4);
    read_check('h8020, 4);

    // Reserved bits and values above the range
    i2c_read(`CTC_A_RANGE_ERR_CNT, 1, words);
    count_before = words[0];
    range_errors = 0;
    foreach (en_data[index]) begin
      legalize('h21, en_data[index], accept, range_err, en_shadow);
      range_errors += range_err;
      legalize('h22, slots_data[index], accept, range_err, slots_shadow);
      range_errors += range_err;
      fc_write(`CTC_A_STREAM_EN, en_data[index]);
      fc_write(`CTC_A_STREAM_SLOTS, slots_data[index]);
      stream_read_check($sformatf("after writing 0x%04h and 0x%04h", en_data[index],
                                  slots_data[index]), en_shadow, slots_shadow, en_active,
                        slots_active);
    end
    i2c_read(`CTC_A_RANGE_ERR_CNT, 1, words);
    check16("RANGE_ERR_CNT after the streaming writes", words[0], 16'(count_before + range_errors));

    // Commit taken at the boundary
    legalize('h21, 16'h0001, accept, range_err, en_shadow);
    legalize('h22, 16'd3, accept, range_err, slots_shadow);
    fc_write(`CTC_A_STREAM_EN, 16'h0001);
    fc_write(`CTC_A_STREAM_SLOTS, 16'd3);
    fc_write(`CTC_A_CMD, 16'h0001);
    idle(3);
    stream_boundary(en_active, slots_active, en_shadow, slots_shadow);
    en_active    = en_shadow;
    slots_active = slots_shadow;
    stream_read_check("after a commit", en_shadow, slots_shadow, en_active, slots_active);

    // A write in the cycle after the boundary is held for the next commit
    fc_write(`CTC_A_CMD, 16'h0001);
    idle(3);
    fc_around_boundary(1, `CTC_A_STREAM_SLOTS, 16'd12);
    idle(DELAY_MAX + 5);
    legalize('h22, 16'd12, accept, range_err, slots_shadow);
    stream_read_check("after a held write", en_shadow, slots_shadow, en_active, slots_active);
    fc_write(`CTC_A_STREAM_EN, 16'h0000);
    legalize('h21, 16'h0000, accept, range_err, en_shadow);
    fc_write(`CTC_A_CMD, 16'h0001);
    idle(3);
    stream_boundary(en_active, slots_active, en_shadow, slots_shadow);
    en_active    = en_shadow;
    slots_active = slots_shadow;
    stream_read_check("after the held write's commit", en_shadow, slots_shadow, en_active,
                      slots_active);

    // No commit armed, so the boundary takes nothing
    fc_write(`CTC_A_STREAM_EN, 16'h0001);
    fc_write(`CTC_A_STREAM_SLOTS, 16'd5);
    legalize('h21, 16'h0001, accept, range_err, en_shadow);
    legalize('h22, 16'd5, accept, range_err, slots_shadow);
    idle(3);
    stream_boundary(en_active, slots_active, en_active, slots_active);

    // A shadow upset in STREAM_SLOTS refuses the commit whole
    i2c_read(`CTC_A_COMMIT_REF_CNT, 1, words);
    count_before = words[0];
    position = shadow_position('h22, 1);
    flip_shadow(position);
    fc_write(`CTC_A_CMD, 16'h0001);
    idle(3);
    stream_boundary(en_active, slots_active, en_active, slots_active);
    i2c_read(`CTC_A_COMMIT_REF_CNT, 1, words);
    check16("COMMIT_REFUSED_CNT after a STREAM_SLOTS upset", words[0], 16'(count_before + 1));
    fc_write(`CTC_A_STREAM_SLOTS, 16'd5);
    fc_write(`CTC_A_CMD, 16'h0001);
    idle(3);
    stream_boundary(en_active, slots_active, en_shadow, slots_shadow);
    en_active    = en_shadow;
    slots_active = slots_shadow;

    // Upsets of the active copies, each repaired in one cycle
    i2c_read(`CTC_A_SCRUB_CNT, 1, words);
    count_before = words[0];
    upset_copy_bit(1, shadow_position('h21, 0));
    idle(3);
    upset_copy_bit(2, shadow_position('h22, 4));
    idle(3);
    upset_copy_bit(0, shadow_position('h22, 0));
    idle(10);
    check16("STREAM_EN output after the upsets", {15'd0, stream_en}, en_active);
    check16("STREAM_SLOTS output after the upsets", {11'd0, stream_slots}, slots_active);
    i2c_read(`CTC_A_SCRUB_CNT, 1, words);
    check16("SCRUB_CNT after three upsets", words[0], 16'(count_before + 3));
    stream_read_check("after the upsets", en_shadow, slots_shadow, en_active, slots_active);
  endtask

  // ---------------------------------------------------------------------------
  // Failover registers
  // ---------------------------------------------------------------------------
  typedef logic [15:0] failover_words_t[3];

  // Outputs as register words, in address order from FAILOVER_EN
  function automatic failover_words_t failover_outputs();
    failover_words_t words;
    words[0] = {15'd0, failover_en};
    words[1] = {15'd0, fcmd_primary};
    words[2] = {8'd0, failover_limit};
    return words;
  endfunction

  task automatic failover_output_check(input string what, input failover_words_t want);
    failover_words_t got;
    got = failover_outputs();
    check16({"FAILOVER_EN output ", what}, got[0], want[0]);
    check16({"FCMD_PRIMARY output ", what}, got[1], want[1]);
    check16({"FAILOVER_LIMIT output ", what}, got[2], want[2]);
  endtask

  // Shadow and voted words of the three registers, the voted ones only when
  // asked, as every I2C word takes some 8,000 cycles
  task automatic failover_read_check(input string what, input failover_words_t shadow,
                                     input failover_words_t active, input bit voted = 1);
    logic [15:0] words[$];
    i2c_read(`CTC_A_FAILOVER_EN, 3, words);
    for (int index = 0; index < 3; index++)
      check16($sformatf("shadow 0x%04h %s", `CTC_A_FAILOVER_EN + index, what), words[index],
              shadow[index]);
    if (!voted) return;
    i2c_read('h8000 | `CTC_A_FAILOVER_EN, 3, words);
    for (int index = 0; index < 3; index++)
      check16($sformatf("active 0x%04h %s", `CTC_A_FAILOVER_EN + index, what), words[index],
              active[index]);
  endtask

  // Boundary with the outputs checked in (B, 0) and (B, 0) + 1
  task automatic failover_boundary(input failover_words_t old_words,
                                   input failover_words_t new_words);
    @(posedge clk);
    #1;
    orbit = 1'b1;
    #1;
    failover_output_check("in (B, 0)", old_words);
    @(posedge clk);
    #1;
    orbit = 1'b0;
    failover_output_check("in (B, 0) + 1", new_words);
    idle(DELAY_MAX + 5);
  endtask

  // Writes three values, legalized by the register reference
  task automatic failover_write(input logic [15:0] data[3], inout failover_words_t shadow,
                                inout int range_errors);
    bit          accept;
    bit          range_err;
    logic [15:0] value;
    for (int index = 0; index < 3; index++) begin
      legalize(`CTC_A_FAILOVER_EN + index, data[index], accept, range_err, value);
      if (accept) shadow[index] = value;
      range_errors += range_err;
      fc_write(16'(`CTC_A_FAILOVER_EN + index), data[index]);
    end
  endtask

  task automatic scenario_failover();
    logic [15:0]     words  [$];
    logic [15:0]     data   [3];
    logic [15:0]     patterns[7][3] = '{
        '{16'hFFFE, 16'h0001, 16'h0000},
        '{16'h0001, 16'hFFFE, 16'h00FF},
        '{16'hFFFF, 16'h0003, 16'hFF00},
        '{16'h8000, 16'h8001, 16'h0001},
        '{16'h0001, 16'h0000, 16'h1234},
        '{16'h0000, 16'h0001, 16'h0100},
        '{16'h0001, 16'h0000, 16'h0080}
    };
    failover_words_t shadow;
    failover_words_t active;
    logic [15:0]     count_before;
    int              range_errors;
    $display("tb_cfg: cycle %0d: failover registers", cycle);

    // Reset values
    apply_reset(3);
    idle(10);
    for (int index = 0; index < 3; index++) begin
      shadow[index] = reset_value(`CTC_A_FAILOVER_EN + index);
      active[index] = shadow[index];
    end
    failover_output_check("after reset", active);
    failover_read_check("after reset", shadow, active);

    // Reserved bits, and FAILOVER_LIMIT 0 clamped to 1
    i2c_read(`CTC_A_RANGE_ERR_CNT, 1, words);
    count_before = words[0];
    range_errors = 0;
    foreach (patterns[round]) begin
      data = patterns[round];
      failover_write(data, shadow, range_errors);
      failover_read_check($sformatf("after writing pattern %0d", round), shadow, active,
                          round == $size(patterns) - 1);
    end
    i2c_read(`CTC_A_RANGE_ERR_CNT, 1, words);
    check16("RANGE_ERR_CNT after the failover writes", words[0], 16'(count_before + range_errors));
    checks++;
    if (range_errors < 3) fail($sformatf("only %0d clamped failover writes", range_errors));

    // Commit, loaded with the other groups without delay
    data = '{16'h0000, 16'h0001, 16'h0003};
    failover_write(data, shadow, range_errors);
    fc_write(`CTC_A_CMD, 16'h0001);
    idle(3);
    failover_boundary(active, shadow);
    active = shadow;
    failover_read_check("after a commit", shadow, active);

    // A clamped write in the cycle after the boundary is held for the next
    // commit
    fc_write(`CTC_A_CMD, 16'h0001);
    idle(3);
    fc_around_boundary(1, `CTC_A_FAILOVER_LIMIT, 16'h0000);
    idle(DELAY_MAX + 5);
    begin
      bit accept;
      bit range_err;
      legalize(`CTC_A_FAILOVER_LIMIT, 16'h0000, accept, range_err, shadow[2]);
    end
    failover_read_check("after a held write", shadow, active);
    fc_write(`CTC_A_CMD, 16'h0001);
    idle(3);
    failover_boundary(active, shadow);
    active = shadow;

    // A shadow upset in FAILOVER_LIMIT refuses the commit whole, until the
    // register is written again
    data = '{16'h0001, 16'h0000, 16'h00C8};
    failover_write(data, shadow, range_errors);
    i2c_read(`CTC_A_COMMIT_REF_CNT, 1, words);
    count_before = words[0];
    flip_shadow(shadow_position(`CTC_A_FAILOVER_LIMIT, 6));
    shadow[2][6] = !shadow[2][6];
    fc_write(`CTC_A_CMD, 16'h0001);
    idle(3);
    failover_boundary(active, active);
    i2c_read(`CTC_A_COMMIT_REF_CNT, 1, words);
    check16("COMMIT_REFUSED_CNT after a FAILOVER_LIMIT upset", words[0], 16'(count_before + 1));
    failover_read_check("after a refused commit", shadow, active);
    data = '{16'h0001, 16'h0000, 16'h00C8};
    failover_write(data, shadow, range_errors);
    fc_write(`CTC_A_CMD, 16'h0001);
    idle(3);
    failover_boundary(active, shadow);
    active = shadow;

    // Every bit of the three registers upset in a random copy, each repaired
    // in one cycle without reaching the outputs
    i2c_read(`CTC_A_SCRUB_CNT, 1, words);
    count_before = words[0];
    for (int index = 0; index < 3; index++) begin
      for (int word_bit = 0; word_bit < (index == 2 ? 8 : 1); word_bit++) begin
        upset_copy_bit($urandom_range(0, 2), shadow_position(`CTC_A_FAILOVER_EN + index, word_bit));
        failover_output_check("after an upset", active);
        idle(2);
      end
    end
    idle(10);
    i2c_read(`CTC_A_SCRUB_CNT, 1, words);
    check16("SCRUB_CNT after ten upsets", words[0], 16'(count_before + 10));
    failover_read_check("after the upsets", shadow, active);
  endtask

  // ---------------------------------------------------------------------------
  // Regional readout settings
  // ---------------------------------------------------------------------------
  typedef logic [15:0] r3_words_t[2];

  function automatic r3_words_t r3_outputs();
    r3_words_t words;
    words[0] = {7'd0, r3_latency};
    words[1] = {11'd0, r3_buffers};
    return words;
  endfunction

  task automatic r3_output_check(input string what, input r3_words_t want);
    r3_words_t got;
    got = r3_outputs();
    check16({"R3_LATENCY output ", what}, got[0], want[0]);
    check16({"R3_BUFFERS output ", what}, got[1], want[1]);
  endtask

  task automatic r3_read_check(input string what, input r3_words_t shadow, input r3_words_t active,
                               input bit voted = 1);
    logic [15:0] words[$];
    i2c_read(`CTC_A_R3_LATENCY, 2, words);
    for (int index = 0; index < 2; index++)
      check16($sformatf("shadow 0x%04h %s", `CTC_A_R3_LATENCY + index, what), words[index],
              shadow[index]);
    if (!voted) return;
    i2c_read('h8000 | `CTC_A_R3_LATENCY, 2, words);
    for (int index = 0; index < 2; index++)
      check16($sformatf("active 0x%04h %s", `CTC_A_R3_LATENCY + index, what), words[index],
              active[index]);
  endtask

  task automatic r3_boundary(input r3_words_t old_words, input r3_words_t new_words);
    @(posedge clk);
    #1;
    orbit = 1'b1;
    #1;
    r3_output_check("in (B, 0)", old_words);
    @(posedge clk);
    #1;
    orbit = 1'b0;
    r3_output_check("in (B, 0) + 1", new_words);
    idle(DELAY_MAX + 5);
  endtask

  task automatic r3_write(input logic [15:0] data[2], inout r3_words_t shadow,
                          inout int range_errors);
    bit          accept;
    bit          range_err;
    logic [15:0] value;
    for (int index = 0; index < 2; index++) begin
      legalize(`CTC_A_R3_LATENCY + index, data[index], accept, range_err, value);
      if (accept) shadow[index] = value;
      range_errors += range_err;
      fc_write(16'(`CTC_A_R3_LATENCY + index), data[index]);
    end
  endtask

  task automatic scenario_r3_settings();
    logic [15:0] words   [$];
    logic [15:0] data    [2];
    logic [15:0] patterns[8][2] = '{
        '{16'h0000, 16'h0000},
        '{16'h000F, 16'h0011},
        '{16'h0010, 16'h0001},
        '{16'h01E0, 16'h0010},
        '{16'h01E1, 16'h001F},
        '{16'hFFFF, 16'hFFE0},
        '{16'hFE11, 16'hFFE5},
        '{16'h0123, 16'h0007}
    };
    r3_words_t   shadow;
    r3_words_t   active;
    logic [15:0] count_before;
    int          range_errors;
    $display("tb_cfg: cycle %0d: regional readout settings", cycle);

    // Reset values
    apply_reset(3);
    idle(10);
    for (int index = 0; index < 2; index++) begin
      shadow[index] = reset_value(`CTC_A_R3_LATENCY + index);
      active[index] = shadow[index];
    end
    r3_output_check("after reset", active);
    r3_read_check("after reset", shadow, active);

    // Both ends of each range, clamps from either side and reserved bits
    i2c_read(`CTC_A_RANGE_ERR_CNT, 1, words);
    count_before = words[0];
    range_errors = 0;
    foreach (patterns[round]) begin
      data = patterns[round];
      r3_write(data, shadow, range_errors);
      r3_read_check($sformatf("after writing pattern %0d", round), shadow, active,
                    round == $size(patterns) - 1);
    end
    i2c_read(`CTC_A_RANGE_ERR_CNT, 1, words);
    check16("RANGE_ERR_CNT after the regional readout writes", words[0],
            16'(count_before + range_errors));
    checks++;
    if (range_errors < 8) fail($sformatf("only %0d clamped regional readout writes", range_errors));

    // Commit, loaded without delay with L1_LATENCY and STREAM_SLOTS
    data = '{16'd16, 16'd1};
    r3_write(data, shadow, range_errors);
    fc_write(`CTC_A_CMD, 16'h0001);
    idle(3);
    r3_boundary(active, shadow);
    active = shadow;
    r3_read_check("after a commit to the lower ends", shadow, active);
    data = '{16'd480, 16'd16};
    r3_write(data, shadow, range_errors);
    fc_write(`CTC_A_CMD, 16'h0001);
    idle(3);
    r3_boundary(active, shadow);
    active = shadow;

    // A write in the cycle after the boundary is held for the next commit
    fc_write(`CTC_A_CMD, 16'h0001);
    idle(3);
    fc_around_boundary(1, `CTC_A_R3_BUFFERS, 16'h0000);
    idle(DELAY_MAX + 5);
    begin
      bit accept;
      bit range_err;
      legalize(`CTC_A_R3_BUFFERS, 16'h0000, accept, range_err, shadow[1]);
    end
    r3_read_check("after a held write", shadow, active);
    fc_write(`CTC_A_CMD, 16'h0001);
    idle(3);
    r3_boundary(active, shadow);
    active = shadow;

    // A shadow upset in R3_LATENCY refuses the commit whole, until the
    // register is written again
    data = '{16'd200, 16'd12};
    r3_write(data, shadow, range_errors);
    i2c_read(`CTC_A_COMMIT_REF_CNT, 1, words);
    count_before = words[0];
    flip_shadow(shadow_position(`CTC_A_R3_LATENCY, 8));
    shadow[0][8] = !shadow[0][8];
    fc_write(`CTC_A_CMD, 16'h0001);
    idle(3);
    r3_boundary(active, active);
    i2c_read(`CTC_A_COMMIT_REF_CNT, 1, words);
    check16("COMMIT_REFUSED_CNT after an R3_LATENCY upset", words[0], 16'(count_before + 1));
    r3_read_check("after a refused commit", shadow, active);
    r3_write(data, shadow, range_errors);
    fc_write(`CTC_A_CMD, 16'h0001);
    idle(3);
    r3_boundary(active, shadow);
    active = shadow;

    // Every bit of both registers upset in a random copy, each repaired in
    // one cycle without reaching the outputs
    i2c_read(`CTC_A_SCRUB_CNT, 1, words);
    count_before = words[0];
    for (int index = 0; index < 2; index++) begin
      for (int word_bit = 0; word_bit < (index == 0 ? 9 : 5); word_bit++) begin
        upset_copy_bit($urandom_range(0, 2), shadow_position(`CTC_A_R3_LATENCY + index, word_bit));
        r3_output_check("after an upset", active);
        idle(2);
      end
    end
    idle(10);
    i2c_read(`CTC_A_SCRUB_CNT, 1, words);
    check16("SCRUB_CNT after fourteen upsets", words[0], 16'(count_before + 14));
    r3_read_check("after the upsets", shadow, active);
  endtask

  task automatic scenario_reset_mid_transfer();
    logic [15:0] words[$];
    $display("tb_cfg: cycle %0d: reset in the middle of transfers", cycle);
    for (int round = 0; round < 3; round++) begin
      words = '{16'h0003, 16'h0004, 16'h0005, 16'h0006};
      fork
        i2c_write(i2c_addr, 'h12, words);
        begin
          idle($urandom_range(3000, 20000));
          fc_write(`CTC_A_CMD, 16'h0001);
          // Reset is applied while SCL is low. Released with SCL high and SDA
          // low, the target would take the bus state for a START.
          wait (!scl_master);
          bus_dead = 1;
          apply_reset($urandom_range(1, 5));
          fc_write('h13, 16'h0009);
        end
      join
      bus_dead = 0;
      // Fast-command traffic while reset is applied
      fork
        repeat (20) fc_write(16'(random_static()), random_value(0));
        begin
          idle($urandom_range(2, 30));
          apply_reset(3);
        end
      join
      read_check('h12, 2);
      check_status();
    end
  endtask

  // ---------------------------------------------------------------------------
  // Drift moves
  // ---------------------------------------------------------------------------
  function automatic logic [N_CH-1:0] channels(input int list[$]);
    logic [N_CH-1:0] bits;
    bits = '0;
    foreach (list[index]) bits[list[index]] = 1'b1;
    return bits;
  endfunction

  function automatic logic [15:0] offsets(input int coarse, input int fine, input bit mask = 0);
    return {mask, 3'd0, 4'(coarse), 2'd0, 6'(fine)};
  endfunction

  // Boundary followed by enough idle cycles for the counters and the groups
  task automatic move_boundary();
    boundary();
    idle(DELAY_MAX + 10);
  endtask

  task automatic commit_boundary();
    fc_write(`CTC_A_CMD, 16'h0001);
    move_boundary();
  endtask

  // Counters and a few DRIFT_NET words over I2C, every channel's shadow word
  // and net count directly, as register reads take thousands of cycles
  task automatic check_moves();
    read_check(`CTC_A_DRIFT_STATUS, 1);
    read_check(`CTC_A_MOVE_APPL_CNT, 3);
    read_check('h0300 + $urandom_range(0, 27), 2);
    for (int channel = 0; channel < N_CH; channel++) begin
      checks++;
      if (dut.u_regs.o_shadow_words[16*(R_CH_CFG+channel)+:16] !== m_shadow['h100+channel])
        fail($sformatf("CH_CFG[%0d] shadow 0x%04h expected 0x%04h", channel,
                       dut.u_regs.o_shadow_words[16*(R_CH_CFG+channel)+:16],
                       m_shadow['h100+channel]));
      checks++;
      if (dut.net_reg[8*channel+:8] !== 8'(m_net[channel]))
        fail($sformatf("DRIFT_NET[%0d] %0d expected %0d", channel,
                       $signed(dut.net_reg[8*channel+:8]), m_net[channel]));
    end
  endtask

  // Inverts one bit of one copy in the current cycle
  task automatic upset_now(input int which, input int position);
    case (which)
      0: dut.u_copy_a.copy_reg[position] = !dut.u_copy_a.copy_reg[position];
      1: dut.u_copy_b.copy_reg[position] = !dut.u_copy_b.copy_reg[position];
      default: dut.u_copy_c.copy_reg[position] = !dut.u_copy_c.copy_reg[position];
    endcase
    m_scrub_cnt = saturate(m_scrub_cnt + 1);
  endtask

  task automatic scenario_moves();
    int          start_applied;
    logic [15:0] words[$];
    $display("tb_cfg: cycle %0d: drift moves, wraps and coarse limits", cycle);
    start_applied = moves_applied;

    // Channel offsets and an enabling commit
    fc_write('h100, offsets(3, 39));
    fc_write('h101, offsets(5, 0, 1));
    fc_write('h102, offsets(15, 39));
    fc_write('h103, offsets(0, 0, 1));
    fc_write('h104, offsets(7, 20, 1));
    fc_write('h105, offsets(2, 10));
    fc_write('h109, offsets(0, 0));
    fc_write('h10A, offsets(15, 39));
    fc_write(`CTC_A_DRIFT_EN, 16'h0001);
    commit_boundary();

    // Moves at a boundary without a commit: wraps at fine 39 and 0, refusals
    // at coarse 15 and 0
    offer_moves(channels('{0, 2, 4}), channels('{1, 3, 5}));
    idle(3);
    move_boundary();
    check_moves();
    checks++;
    if (!m_move_ref_flag || m_move_ref_cnt != 2) fail("coarse limits not refused");

    // Moves at a boundary with a commit: the written channel keeps the
    // software value, the others move from the committed value
    fc_write('h106, offsets(4, 4));
    fc_write('h107, offsets(1, 1));
    fc_write(`CTC_A_CMD, 16'h0001);
    fc_write('h106, offsets(6, 6));
    fc_write(`CTC_A_PHASE, 16'd12);
    offer_moves(channels('{4, 6}), channels('{7}));
    move_boundary();
    check_moves();

    // A written channel drops its moves until a commit is accepted
    fc_write('h108, offsets(9, 9));
    for (int round = 0; round < 2; round++) begin
      offer_moves(channels('{8}), '0);
      move_boundary();
    end
    checks++;
    if (m_dropped_cnt < 3) fail("moves on written channels not dropped");
    commit_boundary();
    offer_moves(channels('{8}), '0);
    move_boundary();
    check_moves();

    // DRIFT_NET saturates at both ends
    for (int round = 0; round < 131; round++) begin
      offer_moves(channels('{9}), channels('{10}));
      boundary();
      idle(6);
    end
    idle(DELAY_MAX);
    read_check('h0309, 2);
    checks++;
    if (m_net[9] != 127 || m_net[10] != -128) fail("DRIFT_NET not saturated");

    // A commit that keeps DRIFT_EN at 1 leaves DRIFT_NET alone
    fc_write('h110, offsets(1, 2));
    offer_moves(channels('{5}), '0);
    commit_boundary();
    read_check('h0309, 2);

    // Disabling, then an enabling commit that clears DRIFT_NET before its own
    // boundary's moves
    fc_write(`CTC_A_DRIFT_EN, 16'h0000);
    commit_boundary();
    read_check('h0309, 2);
    fc_write(`CTC_A_DRIFT_EN, 16'h0001);
    fc_write(`CTC_A_CMD, 16'h0001);
    offer_moves(channels('{10}), channels('{9}));
    move_boundary();
    read_check('h0300, 16);
    checks++;
    if (m_net[9] != -1 || m_net[10] != 1 || m_net[5] != 0) fail("DRIFT_NET not cleared by the enable");

    // Every channel moves at each boundary, up and down in turn, until the
    // applied count saturates
    for (int round = 0; round < 65536 / N_CH + 4; round++) begin
      if (round % 2 == 0) offer_moves('1, '0);
      else offer_moves('0, '1);
      boundary();
      idle(4);
    end
    idle(DELAY_MAX);
    read_check(`CTC_A_MOVE_APPL_CNT, 3);
    checks++;
    if (m_applied_cnt != 16'hFFFF) fail("MOVE_APPLIED_CNT not saturated");

    // CMD.CLEAR clears the counters and the flag, not DRIFT_NET
    fc_write(`CTC_A_CMD, 16'h0008);
    idle(5);
    check_moves();
    offer_moves(channels('{2}), '0);
    move_boundary();
    check_moves();

    // A copy upset in the cycle that takes the moves and in the one that
    // applies them
    for (int round = 0; round < 6; round++) begin
      int channel;
      int position;
      channel  = 11 + round % 3;
      position = shadow_position('h100 + channel, $urandom_range(0, 1) ? 8 : 0);
      offer_moves(channels('{channel}), channels('{channel + 3}));
      @(posedge clk);
      #1;
      orbit = 1'b1;
      if (round < 3) upset_now(round, position);
      @(posedge clk);
      #1;
      orbit = 1'b0;
      if (round >= 3) upset_now(round - 3, position);
      @(posedge clk);
      #2;
      checks++;
      if (dut.u_copy_a.copy_reg !== dut.u_copy_b.copy_reg ||
          dut.u_copy_b.copy_reg !== dut.u_copy_c.copy_reg)
        fail("copies differ after a move with an upset");
      idle(DELAY_MAX + 10);
    end
    check_status();

    // Writes landing next to a boundary with moves, with and without a
    // commit: a write at (B, 0) drops the move, later ones come after it
    for (int offset = -2; offset <= 3; offset++) begin
      for (int with_commit = 0; with_commit < 2; with_commit++) begin
        int channel;
        channel = 16 + (offset + 2) * 2 + with_commit;
        if (with_commit) fc_write(`CTC_A_CMD, 16'h0001);
        offer_moves(channels('{channel}), '0);
        idle(3);
        fc_around_boundary(offset, 16'h100 + 16'(channel), offsets(2, 30 + offset));
        idle(DELAY_MAX + 5);
      end
    end
    commit_boundary();
    check_moves();

    // A deskew group that failed its check leaves the written channel's
    // moves dropped at later boundaries, with or without a commit, until a
    // deskew group loads
    for (int with_commit = 0; with_commit < 2; with_commit++) begin
      int          channel;
      logic [15:0] mended;
      channel = 30 + with_commit;
      fc_write(16'h100 + 16'(channel), offsets((m_active['h100+channel][11:8] + 3) % 15, 20));
      fc_write(`CTC_A_CMD, 16'h0001);
      idle(5);
      @(posedge clk);
      #1;
      orbit = 1'b1;
      @(posedge clk);
      #1;
      orbit = 1'b0;
      flip_shadow(shadow_position(`CTC_A_PHASE, 0), 1);
      idle(DELAY_MAX + 10);
      mended = m_shadow[`CTC_A_PHASE];
      mended[0] = !mended[0];
      fc_write(`CTC_A_PHASE, mended);
      if (with_commit) fc_write(`CTC_A_CMD, 16'h0001);
      offer_moves(channels('{channel}), '0);
      move_boundary();
    end
    check_moves();

    // Moves at a boundary whose commit is refused apply on the voted values,
    // but for a channel whose shadow fails its parity check, whose upset stays
    flip_shadow(shadow_position('h111, 3));
    flip_shadow(shadow_position(`CTC_A_SKEW_A, 1));
    fc_write(`CTC_A_CMD, 16'h0001);
    offer_moves(channels('{17}), channels('{16}));
    move_boundary();
    check_status();
    check_moves();
    fc_write(`CTC_A_CMD, 16'h0001);
    offer_moves(channels('{17}), '0);
    flip_shadow(shadow_position(`CTC_A_SKEW_A, 1));
    move_boundary();
    check_status();
    flip_shadow(shadow_position('h111, 3));
    offer_moves(channels('{17}), '0);
    commit_boundary();
    check_status();
    check_moves();

    // Moves offered while reset is applied are dropped
    offer_moves(channels('{0}), '0);
    apply_reset(2);
    move_boundary();
    check_moves();
    read_check(`CTC_A_DRIFT_EN, 8);

    checks++;
    if (moves_applied - start_applied < 250 || moves_refused < 2 || moves_dropped < 5)
      fail($sformatf("too few moves: %0d applied, %0d refused, %0d dropped",
                     moves_applied - start_applied, moves_refused, moves_dropped));
  endtask

  // ---------------------------------------------------------------------------
  // Noise monitor settings
  // ---------------------------------------------------------------------------
  // Shadow words of the six settings, compared directly with the model, as an
  // I2C read takes thousands of cycles
  task automatic noise_shadow_check(input string what);
    for (int addr = 'h40; addr <= 'h45; addr++) begin
      check16($sformatf("shadow 0x%04h %s", addr, what),
              dut.u_regs.o_shadow_words[16*(32+addr-'h40)+:16], m_shadow[addr]);
    end
  endtask

  task automatic scenario_noise_settings();
    logic [15:0] patterns[$];
    logic [15:0] words[$];
    logic [15:0] count_before;
    int          range_errors;
    $display("tb_cfg: cycle %0d: noise monitor settings", cycle);

    // Reset values, shadow and voted, and the unmapped words after them
    apply_reset(3);
    idle(10);
    read_check('h40, 10);
    read_check('h8040, 6);
    read_check('h3E, 2);

    // Edges of every range, reserved bits, and a commit of each pattern
    patterns = '{
        16'd0,
        16'd3546,
        16'd3547,
        16'h0FFF,
        16'hFFFF,
        16'hF00C,
        16'd12,
        16'd13,
        16'd256,
        16'd257,
        16'h01FF,
        16'h8001,
        16'd100,
        16'd101
    };
    i2c_read(`CTC_A_RANGE_ERR_CNT, 1, words);
    count_before = words[0];
    range_errors = 0;
    foreach (patterns[pattern]) begin
      for (int addr = 'h40; addr <= 'h45; addr++) begin
        bit          accept;
        bit          range_err;
        logic [15:0] value;
        legalize(addr, patterns[pattern], accept, range_err, value);
        range_errors += range_err;
        fc_write(16'(addr), patterns[pattern]);
      end
      noise_shadow_check($sformatf("after writing 0x%04h", patterns[pattern]));
      fc_write(`CTC_A_CMD, 16'h0001);
      idle(3);
      boundary();
      idle(DELAY_MAX + 5);
    end
    i2c_read(`CTC_A_RANGE_ERR_CNT, 1, words);
    check16("RANGE_ERR_CNT after the noise writes", words[0],
            16'(saturate(count_before + range_errors)));
    read_check('h8040, 6);

    // The same through I2C, one transaction over the six registers
    words = '{16'd3000, 16'd3600, 16'd9, 16'd7, 16'h0003, 16'd300};
    i2c_write(i2c_addr, 'h40, words);
    read_check('h40, 6);
    fc_write(`CTC_A_CMD, 16'h0001);
    idle(3);
    boundary();
    idle(DELAY_MAX + 5);
    read_check('h8040, 6);

    // A write in the cycle after the boundary is held for the next commit
    fc_write(`CTC_A_CMD, 16'h0001);
    idle(3);
    fc_around_boundary(1, `CTC_A_NOISE_THRESHOLD, 16'd555);
    idle(DELAY_MAX + 5);
    read_check('h8043, 1);
    fc_write(`CTC_A_CMD, 16'h0001);
    idle(3);
    boundary();
    idle(DELAY_MAX + 5);

    // A shadow upset in NOISE_THRESHOLD refuses the commit whole, until the
    // register is written again
    fc_write(`CTC_A_NOISE_PERIOD, 16'd2);
    flip_shadow(shadow_position(`CTC_A_NOISE_THRESHOLD, 13));
    fc_write(`CTC_A_CMD, 16'h0001);
    idle(3);
    boundary();
    idle(DELAY_MAX + 5);
    check_status();
    fc_write(`CTC_A_NOISE_THRESHOLD, 16'd20);
    fc_write(`CTC_A_CMD, 16'h0001);
    idle(3);
    boundary();
    idle(DELAY_MAX + 5);
    read_check('h8040, 6);

    // Every bit of the six settings upset in one copy, each repaired in one
    // cycle without reaching the outputs
    for (int addr = 'h40; addr <= 'h45; addr++) begin
      int widths[6] = '{12, 12, 4, 16, 1, 9};
      for (int word_bit = 0; word_bit < widths[addr-'h40]; word_bit++) begin
        upset_copy_bit($urandom_range(0, 2), shadow_position(addr, word_bit));
        idle(1);
      end
    end
    idle(10);
    check_status();
  endtask

  // ---------------------------------------------------------------------------
  // Automatic mask
  // ---------------------------------------------------------------------------
  function automatic int some_channel();
    return $urandom_range(0, N_CH - 1);
  endfunction

  task automatic mask_boundary();
    boundary();
    idle(8);
  endtask

  // The words of the channels in a list, read over I2C
  task automatic mask_read_check(input int list[$]);
    bit words[int];
    foreach (list[index]) words[list[index]/16] = 1;
    foreach (words[word]) read_check(`CTC_A_AUTO_MASK + word, 1);
  endtask

  task automatic scenario_auto_mask();
    int          chosen[$];
    int          channel;
    int          other;
    logic [15:0] words[$];
    logic [15:0] count_before;
    $display("tb_cfg: cycle %0d: automatic mask", cycle);

    // Clear after reset, with the absent boards' registers reading 0 without
    // a bus read
    apply_reset(3);
    idle(10);
    read_check(`CTC_A_AUTO_MASK, N_BOARDS < 16 ? N_BOARDS + 1 : 16);

    // New bits are taken only in a boundary's load cycle
    chosen = '{0, 5, N_CH - 1, N_CH / 2};
    offer_mask(channels(chosen));
    idle(30);
    checks++;
    if (auto_mask !== '0) fail("automatic mask set away from a boundary");
    mask_boundary();
    checks++;
    if (auto_mask !== channels(chosen)) fail("new mask bits not applied at the boundary");
    mask_read_check(chosen);

    // Clear requests from I2C and from fast commands accumulate and act at the
    // next boundary, whether or not it takes a commit
    words = '{16'h0001};
    i2c_write(i2c_addr, `CTC_A_AUTO_MASK, words);
    fc_write(16'(`CTC_A_AUTO_MASK + (N_CH - 1) / 16), 16'h8000);
    fc_write(16'(`CTC_A_AUTO_MASK + (N_CH / 2) / 16), 16'h0001);
    mask_read_check(chosen);
    checks++;
    if (auto_mask !== channels(chosen)) fail("clear request acted before the boundary");
    mask_boundary();
    checks++;
    if (auto_mask !== channels('{5})) fail("clear requests not applied at the boundary");
    fc_write(`CTC_A_AUTO_MASK, 16'h0020);
    fc_write(`CTC_A_CMD, 16'h0001);
    boundary();
    idle(DELAY_MAX + 5);
    checks++;
    if (auto_mask !== '0) fail("clear request not applied at a commit boundary");

    // Writes of ones to bits already clear, and to the absent boards'
    // registers, change nothing and count no range error
    fc_write(`CTC_A_AUTO_MASK, 16'hFFFF);
    if (N_BOARDS < 16) fc_write(16'(`CTC_A_AUTO_MASK + N_BOARDS), 16'hFFFF);
    offer_mask(channels('{3}));
    mask_boundary();
    checks++;
    if (auto_mask !== channels('{3})) fail("mask of channel 3 not set after a clear of its word");
    check_status();

    // A clear completing at (B, 0) acts at B, one completing in the load
    // cycle (B, 0) + 1 at the boundary after it
    for (int offset = -3; offset <= 2; offset++) begin
      channel = some_channel();
      offer_mask(channels('{channel}));
      mask_boundary();
      fc_around_boundary(offset, 16'(`CTC_A_AUTO_MASK + channel / 16), 16'(1 << (channel % 16)));
      idle(5);
      checks++;
      if (auto_mask[channel] !== (offset >= 0))
        fail($sformatf("clear at offset %0d: mask bit %b", offset, auto_mask[channel]));
      mask_boundary();
    end

    // Clear and new mask of one channel at one boundary: the channel ends
    // masked, while the clear of another channel acts
    channel = some_channel();
    other   = (channel + 17) % N_CH;
    offer_mask(channels('{channel, other}));
    mask_boundary();
    fc_write(16'(`CTC_A_AUTO_MASK + channel / 16), 16'(1 << (channel % 16)));
    fc_write(16'(`CTC_A_AUTO_MASK + other / 16), 16'(1 << (other % 16)));
    offer_mask(channels('{channel}));
    mask_boundary();
    checks++;
    if (!auto_mask[channel] || auto_mask[other]) fail("clear and mask at one boundary");
    mask_read_check('{channel, other});

    // A boundary during an earlier commit's switch still loads the mask
    fc_write(`CTC_A_CMD, 16'h0001);
    boundary();
    idle(3);
    fc_write(16'(`CTC_A_AUTO_MASK + channel / 16), 16'(1 << (channel % 16)));
    offer_mask(channels('{other}));
    idle(3);
    boundary();
    idle(DELAY_MAX + 5);
    checks++;
    if (auto_mask[channel] || !auto_mask[other]) fail("mask not loaded during a commit switch");

    // No load without the time base running
    fc_write(16'(`CTC_A_AUTO_MASK + other / 16), 16'(1 << (other % 16)));
    offer_mask(channels('{channel}));
    run = 1'b0;
    boundary();
    run = 1'b1;
    idle(5);
    checks++;
    if (auto_mask[channel] || !auto_mask[other] || !mask_ready)
      fail("automatic mask loaded without the time base");
    mask_boundary();

    // CMD.CLEAR leaves the mask and the waiting clears alone
    offer_mask(channels('{1, 2}));
    mask_boundary();
    fc_write(`CTC_A_AUTO_MASK, 16'h0002);
    fc_write(`CTC_A_CMD, 16'h0008);
    idle(5);
    checks++;
    if (!auto_mask[1] || !auto_mask[2]) fail("CMD.CLEAR changed the automatic mask");
    mask_boundary();
    checks++;
    if (auto_mask[1] || !auto_mask[2]) fail("CMD.CLEAR dropped a waiting clear");
    check_status();

    // Both sources in one cycle, on one register and on two registers, away
    // from a boundary
    offer_mask(channels('{2, 16, 17, 18}));
    mask_boundary();
    fc_data_drive = 16'h0001;
    fc_follow_i2c = 1'b1;
    words = '{16'h0002};
    i2c_write(i2c_addr, `CTC_A_AUTO_MASK + 1, words);
    fc_follow_i2c = 1'b0;
    mask_boundary();
    checks++;
    if (auto_mask[16] || auto_mask[17] || !auto_mask[2] || !auto_mask[18])
      fail("same-cycle clears of one register");
    fc_data_drive  = 16'h0004;
    fc_follow_i2c  = 1'b1;
    fc_follow_flip = 16'h0001;
    words = '{16'h0004};
    i2c_write(i2c_addr, `CTC_A_AUTO_MASK + 1, words);
    fc_follow_i2c  = 1'b0;
    fc_follow_flip = 16'h0000;
    mask_boundary();
    checks++;
    if (auto_mask[2] || auto_mask[18]) fail("same-cycle clears of two registers");

    // Scrub of the copies: several bits of one register in one cycle count
    // once, two registers twice, and a repair in the load cycle of a clear of
    // the same bit once
    offer_mask('1);
    mask_boundary();
    i2c_read(`CTC_A_SCRUB_CNT, 1, words);
    count_before = words[0];
    @(posedge clk);
    #2;
    upset_mask_now(0, '{0, 1, 15});
    @(posedge clk);
    #2;
    check_mask_copies("after three upsets in one register");
    upset_mask_now(1, '{3, N_CH - 1});
    upset_mask_now(2, '{4});
    @(posedge clk);
    #2;
    check_mask_copies("after upsets in two registers");
    fc_write(`CTC_A_AUTO_MASK, 16'h0100);
    @(posedge clk);
    #1;
    orbit = 1'b1;
    #1;
    upset_mask_now(2, '{8, 9});
    @(posedge clk);
    #1;
    orbit = 1'b0;
    #1;
    check_mask_copies("after an upset in the load cycle");
    checks++;
    if (auto_mask[8] || !auto_mask[9]) fail("upset in the load cycle changed the result");
    idle(10);
    i2c_read(`CTC_A_SCRUB_CNT, 1, words);
    check16("SCRUB_CNT after the mask upsets", words[0], 16'(saturate(count_before + 4)));
    mask_read_check('{0, N_CH - 1});

    // Reset clears the mask and the waiting clears
    fc_write(`CTC_A_AUTO_MASK, 16'h0400);
    apply_reset(2);
    idle(5);
    checks++;
    if (auto_mask !== '0) fail("automatic mask not cleared by reset");
    offer_mask(channels('{10}));
    mask_boundary();
    checks++;
    if (!auto_mask[10]) fail("a clear from before reset acted after it");
    mask_read_check('{10});
    checks++;
    if (masks_taken < 12 || mask_clear_writes < 14)
      fail($sformatf("too few mask cases: %0d taken, %0d clears", masks_taken, mask_clear_writes));
  endtask

  // Random traffic from every source, with exact output checks each cycle
  task automatic scenario_traffic();
    int stop_cycle;
    $display("tb_cfg: cycle %0d: random traffic", cycle);
    stop_cycle = cycle + TRAFFIC_CYCLES;
    fork
      while (cycle < stop_cycle) begin
        logic [15:0] words[$];
        int          addr;
        addr = random_static();
        words.delete();
        repeat ($urandom_range(1, 3)) words.push_back(random_value(addr));
        if ($urandom_range(0, 5) == 0) begin
          addr  = `CTC_A_AUTO_MASK + $urandom_range(0, N_BOARDS - 1);
          words = '{16'($urandom)};
        end
        i2c_write(i2c_addr, addr, words);
        read_check($urandom_range(0, 1) ? addr : 'h8000 + addr, 2);
      end
      while (cycle < stop_cycle) begin
        case ($urandom_range(
            0, 9
        ))
          0: fc_write(`CTC_A_CMD, 16'h0001);
          1: upset_copy();
          2: boundary();
          3: if (!move_ready) begin
            logic [N_CH-1:0] up;
            logic [N_CH-1:0] dn;
            for (int channel = 0; channel < N_CH; channel++) begin
              up[channel] = $urandom_range(0, 3) == 0;
              dn[channel] = !up[channel] && $urandom_range(0, 3) == 0;
            end
            offer_moves(up, dn);
          end
          4: if (!mask_ready) begin
            logic [N_CH-1:0] bits;
            for (int channel = 0; channel < N_CH; channel++) bits[channel] = $urandom_range(0, 5) == 0;
            offer_mask(bits);
          end
          5: fc_write(16'(`CTC_A_AUTO_MASK + $urandom_range(0, N_BOARDS - 1)), 16'($urandom));
          6: begin
            @(posedge clk);
            #2;
            upset_mask_now($urandom_range(0, 2), '{some_channel()});
          end
          default: fc_write(16'(random_static()), random_value(0));
        endcase
        idle($urandom_range(80, 200));
      end
    join
    idle(DELAY_MAX + 10);
    check_status();
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    int seed;
    $display("TEST STARTED tb_cfg");
    for (int addr = 'h10; addr <= 'h2F; addr++) static_addrs.push_back(addr);
    for (int addr = 'h40; addr <= 'h45; addr++) static_addrs.push_back(addr);
    for (int board = 0; board < N_BOARDS; board++) static_addrs.push_back('h30 + board);
    for (int channel = 0; channel < N_CH; channel++) static_addrs.push_back('h100 + channel);
    foreach (group_delay[group]) group_delay[group] = 0;
    group_delay[G_EDGE]   = DELAY_EDGE;
    group_delay[G_DESKEW] = DELAY_DESKEW;
    group_delay[G_COINC]  = DELAY_COINC;
    group_delay[G_SCAN]   = DELAY_SCAN;
    shadow_width          = $bits(dut.u_regs.shadow_reg);
    copy_width            = $bits(dut.u_copy_a.copy_reg);
    i2c_addr              = 7'($urandom_range(8, 119));
    model_reset();

    run = 1'b1;
    repeat (5) @(posedge clk);
    scenario_first_cycle();
    read_check('h18, 1);
    read_check('h1D, 2);
    read_check('h23, 13);
    read_check('h8023, 13);

    if (!SHORT) begin
      scenario_basic();
      scenario_protocol();
      scenario_remote();
    end
    scenario_ranges();
    scenario_commit();
    scenario_boundary_writes();
    scenario_i2c_boundary();
    if (!SHORT) scenario_same_cycle();
    scenario_parity();
    scenario_window_upset();
    scenario_upsets();
    scenario_commands();
    scenario_stream();
    scenario_failover();
    scenario_r3_settings();
    scenario_moves();
    scenario_noise_settings();
    scenario_auto_mask();
    if (!SHORT) scenario_reset_mid_transfer();
    scenario_reset_bus();
    scenario_traffic();

    idle(50);
    checks++;
    if (seen_swap != want_swap || seen_release != want_release || seen_clear != want_clear ||
        seen_noise_release != want_noise_release)
      fail($sformatf(
           "command pulses swap %0d/%0d release %0d/%0d clear %0d/%0d noise release %0d/%0d",
           seen_swap,
           want_swap,
           seen_release,
           want_release,
           seen_clear,
           want_clear,
           seen_noise_release,
           want_noise_release
           ));
    checks++;
    if (i2c_sent.size() != 0) fail("I2C writes acknowledged but never applied");
    checks++;
    if (commits_taken < 10 || commits_refused < 4 || held_writes < 5 ||
        (!SHORT && remote_timeouts < 3))
      fail($sformatf(
           "too few cases: %0d commits, %0d refusals, %0d held, %0d timeouts",
           commits_taken,
           commits_refused,
           held_writes,
           remote_timeouts
           ));
    checks++;
    if (glitches < 100) fail($sformatf("only %0d glitches", glitches));
    checks++;
    if (sda_changes < 100) fail($sformatf("only %0d SDA changes measured", sda_changes));
    $display("tb_cfg: %0d glitches", glitches);
    $display("tb_cfg: %0d SDA changes, %0d to %0d cycles after SCL was sampled low", sda_changes,
             sda_delay_min, sda_delay_max);
    $display("tb_cfg: %0d checks, %0d commits, %0d refused, %0d held writes, %0d bus reads",
             checks, commits_taken, commits_refused, held_writes, remote_reads);
    $display("tb_cfg: %0d moves applied, %0d refused, %0d dropped", moves_applied, moves_refused,
             moves_dropped);
    if (errors == 0) $display("TEST PASSED tb_cfg");
    else $display("TEST FAILED tb_cfg: %0d errors", errors);
    $finish;
  end

endmodule

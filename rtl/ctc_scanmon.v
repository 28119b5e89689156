// ===========================================================================
// ctc_scanmon.v : timing-scan histograms with double banks
// ===========================================================================
`include "ctc_defs.vh"

module ctc_scanmon #(
    parameter N_BOARDS  = 16,
    parameter REC_DELAY = `CTC_REC_DELAY
) (
    input wire clk,
    input wire rst_n,

    // Pending-queue pops
    input wire                     s_pop_valid,
    input wire [  `CTC_XING_W-1:0] s_pop_xing,
    input wire [  16*N_BOARDS-1:0] s_pop_hit,
    input wire [6*16*N_BOARDS-1:0] s_pop_fine,

    // Crossing records
    input wire                     s_rec_valid,
    input wire [  `CTC_XING_W-1:0] s_rec_xing,
    input wire [16*N_BOARDS+438:0] s_rec,

    // Three-bunch updates
    input wire                   s_tb_valid,
    input wire [`CTC_XING_W-1:0] s_tb_trig,
    input wire [15*N_BOARDS-1:0] s_tb_counts,

    // Control
    input wire [3:0] i_hist_board,
    input wire       i_swap,
    input wire       i_release,
    input wire       i_clear,

    // Register read bus
    input  wire                   i_reg_rd,
    input  wire [`CTC_REG_AW-1:0] i_reg_addr,
    output reg                    o_reg_ack,
    output reg  [`CTC_REG_DW-1:0] o_reg_rdata
);

  // -------------------------------------------------------------------------
  // Geometry
  // -------------------------------------------------------------------------
  localparam N_CH = 16 * N_BOARDS;
  localparam N_ENG = 8;
  localparam N_LOCAL = N_CH / N_ENG;
  localparam ROWS_PER_BANK = (N_LOCAL * `CTC_BINS) / 16;
  localparam ROW_W = clog2(2 * ROWS_PER_BANK);
  localparam LOCAL_W = clog2(N_LOCAL);
  localparam INDEX_W = clog2(N_LOCAL * `CTC_BINS);
  localparam BCID_ROWS = (`CTC_BCID_BINS + 15) / 16;
  localparam BCID_ROW_W = 8;
  localparam [BCID_ROW_W-1:0] BCID_LAST_ROW = BCID_ROWS[BCID_ROW_W-1:0] - 1'b1;
  localparam BOARD_W = clog2(N_BOARDS);
  localparam TRIPLE_COUNT = 8 * N_BOARDS;
  localparam [`CTC_REG_AW-1:0] TRIPLE_REGS = TRIPLE_COUNT[`CTC_REG_AW-1:0];
  localparam [8:0] N_CH_LIMIT = N_CH[8:0];
  localparam ARM_GUARD_INT = `CTC_SWAP_GUARD + REC_DELAY;
  localparam AGE_W = 8;
  localparam [AGE_W-1:0] ARM_GUARD = ARM_GUARD_INT[AGE_W-1:0];
  localparam [`CTC_XING_W-1:0] DRAIN_XINGS = 16'd512;
  localparam TRIPLE_MAX = {`CTC_TRIPLE_W{1'b1}};

  // Elaboration only
  // verilator coverage_off
  function integer clog2;
    input integer value;
    reg [31:0] v;
    begin
      v = value[31:0] - 32'd1;
      clog2 = 0;
      while (v > 0) begin
        clog2 = clog2 + 1;
        v = v >> 1;
      end
      if (clog2 == 0) clog2 = 1;
    end
  endfunction
  // verilator coverage_on

  // -------------------------------------------------------------------------
  // Bank state
  // -------------------------------------------------------------------------
  reg  [            1:0] init_reg;
  reg                    ready_reg;
  reg                    cur_bank_reg;
  reg  [`CTC_XING_W-1:0] swap_xing_reg;
  reg                    draining_reg;
  reg                    armed_reg;
  reg  [      AGE_W-1:0] arm_age_reg;
  reg                    swap_pend_reg;
  reg                    frozen_reg;
  reg                    rel_sweep_reg;
  reg                    rel_start_reg;
  reg                    rec_seen_reg;
  reg  [`CTC_XING_W-1:0] last_rec_xing_reg;
  reg                    pend_valid_reg;
  reg  [`CTC_XING_W-1:0] pend_xing_reg;
  reg  [`CTC_HIST_W-1:0] lost_cnt_reg;
  reg                    lost_sticky_reg;

  wire [      N_ENG-1:0] eng_sweep_busy;
  wire [    2*N_ENG-1:0] eng_bank_busy;
  reg  [            1:0] bcid_sweep_reg;
  wire                   sweep_busy;
  wire                   sweep_start;
  wire                   sweep_all;
  wire                   frozen_bank;

  assign sweep_busy = (|eng_sweep_busy) | (|bcid_sweep_reg);

  // -------------------------------------------------------------------------
  // Swap decision at a record with BCID 0
  // -------------------------------------------------------------------------
  wire [`CTC_BCID_W-1:0] rec_bcid;
  wire                   rec_in;
  wire                   swap_now;
  wire                   rec_bank;

  assign rec_bcid = s_rec[`CTC_REC_BCID_LSB(N_CH)+:`CTC_BCID_W];
  assign rec_in = ready_reg & s_rec_valid;
  assign swap_now = rec_in & armed_reg & (arm_age_reg >= ARM_GUARD) & (rec_bcid == {`CTC_BCID_W{1'b0}});

  function bank_of;
    input [`CTC_XING_W-1:0] xing;
    input draining;
    input [`CTC_XING_W-1:0] swap_xing;
    input cur_bank;
    begin
      bank_of = (draining & ($signed(xing - swap_xing) < $signed(16'd0))) ? ~cur_bank : cur_bank;
    end
  endfunction

  assign rec_bank = swap_now ? ~cur_bank_reg : bank_of(
      s_rec_xing, draining_reg, swap_xing_reg, cur_bank_reg
  );

  // -------------------------------------------------------------------------
  // Pops: bank known once the record of their crossing has arrived
  // -------------------------------------------------------------------------
  wire pop_with_rec;
  wire pop_known;
  wire pop_bank;
  wire resolve;

  assign pop_with_rec = rec_in & (s_rec_xing == s_pop_xing);
  assign pop_known = pop_with_rec | (rec_seen_reg & ($signed(
      last_rec_xing_reg - s_pop_xing
  ) >= $signed(
      16'd0
  )));
  assign pop_bank = pop_with_rec ? rec_bank : bank_of(
      s_pop_xing, draining_reg, swap_xing_reg, cur_bank_reg
  );
  assign resolve = rec_in & pend_valid_reg & (s_rec_xing == pend_xing_reg);

  // -------------------------------------------------------------------------
  // Fine-time engines, channel c served by engine c mod 8
  // -------------------------------------------------------------------------
  reg  [    N_ENG-1:0] eng_rd_req;
  reg  [    ROW_W-1:0] eng_rd_row;
  wire [    N_ENG-1:0] eng_rd_valid;
  wire [256*N_ENG-1:0] eng_rd_data;
  wire [     N_CH-1:0] lost;

  genvar eng;
  genvar loc;
  generate
    for (eng = 0; eng < N_ENG; eng = eng + 1) begin : g_eng
      wire [            N_LOCAL-1:0] hit;
      wire [`CTC_FINE_W*N_LOCAL-1:0] fine;
      wire [            N_LOCAL-1:0] lost_local;

      for (loc = 0; loc < N_LOCAL; loc = loc + 1) begin : g_map
        assign hit[loc] = s_pop_hit[N_ENG*loc+eng];
        assign fine[`CTC_FINE_W*loc+:`CTC_FINE_W] =
            s_pop_fine[`CTC_FINE_W*(N_ENG*loc+eng)+:`CTC_FINE_W];
        assign lost[N_ENG*loc+eng] = lost_local[loc];
      end

      ctc_scanmon_engine #(
          .N_LOCAL(N_LOCAL),
          .ROW_W  (ROW_W)
      ) u_engine (
          .clk           (clk),
          .rst_n         (rst_n),
          .i_enable      (ready_reg),
          .i_pop_valid   (s_pop_valid),
          .i_pop_hit     (hit),
          .i_pop_fine    (fine),
          .i_pop_pending (~pop_known),
          .i_pop_bank    (pop_bank),
          .i_resolve     (resolve),
          .i_resolve_bank(rec_bank),
          .o_lost        (lost_local),
          .i_sweep_start (sweep_start),
          .i_sweep_all   (sweep_all),
          .i_sweep_bank  (frozen_bank),
          .o_sweep_busy  (eng_sweep_busy[eng]),
          .i_rd_req      (eng_rd_req[eng]),
          .i_rd_row      (eng_rd_row),
          .o_rd_valid    (eng_rd_valid[eng]),
          .o_rd_data     (eng_rd_data[256*eng+:256]),
          .o_bank_busy   (eng_bank_busy[2*eng+:2])
      );
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Lost increments, counted in two stages
  // -------------------------------------------------------------------------
  localparam GROUPS = N_CH / 16;

  reg     [4:0] lost_group_reg[0:GROUPS-1];
  reg     [8:0] lost_sum;
  integer       group;

  function [4:0] popcount16;
    input [15:0] value;
    integer b;
    begin
      popcount16 = 5'd0;
      for (b = 0; b < 16; b = b + 1) begin
        popcount16 = popcount16 + {4'd0, value[b]};
      end
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (group = 0; group < GROUPS; group = group + 1) begin
        lost_group_reg[group] <= 5'd0;
      end
    end else begin
      for (group = 0; group < GROUPS; group = group + 1) begin
        lost_group_reg[group] <= popcount16(lost[16*group+:16]);
      end
    end
  end

  always @(*) begin
    lost_sum = 9'd0;
    for (group = 0; group < GROUPS; group = group + 1) begin
      lost_sum = lost_sum + {4'd0, lost_group_reg[group]};
    end
  end

  wire [`CTC_HIST_W:0] lost_next;

  assign lost_next = {1'b0, lost_cnt_reg} + {{(`CTC_HIST_W - 8) {1'b0}}, lost_sum};

  always @(posedge clk) begin
    if (!rst_n) begin
      lost_cnt_reg    <= {`CTC_HIST_W{1'b0}};
      lost_sticky_reg <= 1'b0;
    end else if (i_clear) begin
      lost_cnt_reg    <= {`CTC_HIST_W{1'b0}};
      lost_sticky_reg <= 1'b0;
    end else if (lost_sum != 9'd0) begin
      lost_cnt_reg    <= lost_next[`CTC_HIST_W] ? {`CTC_HIST_W{1'b1}} : lost_next[`CTC_HIST_W-1:0];
      lost_sticky_reg <= 1'b1;
    end
  end

  // -------------------------------------------------------------------------
  // Swap, drain, release and sweep control
  // -------------------------------------------------------------------------
  wire                   release_now;
  wire                   swap_blocked;
  wire [`CTC_XING_W-1:0] drain_age;
  wire                   old_busy;
  wire                   drain_done;
  wire                   arm_now;

  assign release_now = i_release & frozen_reg;
  assign swap_blocked = frozen_reg | rel_sweep_reg | draining_reg | ~ready_reg;
  assign drain_age = last_rec_xing_reg - swap_xing_reg;
  assign old_busy     = cur_bank_reg ? (|(eng_bank_busy & {N_ENG{2'b01}}))
                                     : (|(eng_bank_busy & {N_ENG{2'b10}}));
  assign drain_done   = draining_reg & ~swap_now & ~drain_age[`CTC_XING_W-1] &
                        (drain_age >= DRAIN_XINGS) & ~old_busy;
  assign arm_now = (i_swap & ~swap_blocked & ~release_now) | (swap_pend_reg & ~swap_blocked);

  assign sweep_start = (init_reg == 2'd1) | rel_start_reg;
  assign sweep_all = (init_reg == 2'd1);
  assign frozen_bank = ~cur_bank_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      init_reg          <= 2'd1;
      ready_reg         <= 1'b0;
      cur_bank_reg      <= 1'b0;
      swap_xing_reg     <= {`CTC_XING_W{1'b0}};
      draining_reg      <= 1'b0;
      armed_reg         <= 1'b0;
      arm_age_reg       <= {AGE_W{1'b0}};
      swap_pend_reg     <= 1'b0;
      frozen_reg        <= 1'b0;
      rel_sweep_reg     <= 1'b0;
      rel_start_reg     <= 1'b0;
      rec_seen_reg      <= 1'b0;
      last_rec_xing_reg <= {`CTC_XING_W{1'b0}};
      pend_valid_reg    <= 1'b0;
      pend_xing_reg     <= {`CTC_XING_W{1'b0}};
    end else begin
      // Sweep of both banks after reset
      case (init_reg)
        2'd1: init_reg <= 2'd2;
        2'd2: init_reg <= 2'd3;
        2'd3: begin
          if (~sweep_busy) begin
            init_reg  <= 2'd0;
            ready_reg <= 1'b1;
          end
        end
        default: init_reg <= 2'd0;
      endcase

      // Record stream position
      if (rec_in) begin
        rec_seen_reg      <= 1'b1;
        last_rec_xing_reg <= s_rec_xing;
      end

      // Pops waiting for their record
      if (ready_reg & s_pop_valid & ~pop_known) begin
        pend_valid_reg <= 1'b1;
        pend_xing_reg  <= s_pop_xing;
      end else if (resolve) begin
        pend_valid_reg <= 1'b0;
      end

      // Swap request, waiting while a frozen bank is held or swept
      if (arm_now) begin
        armed_reg     <= 1'b1;
        arm_age_reg   <= {AGE_W{1'b0}};
        swap_pend_reg <= 1'b0;
      end else if (i_swap & ~armed_reg) begin
        swap_pend_reg <= 1'b1;
      end else if (armed_reg && (arm_age_reg != {AGE_W{1'b1}})) begin
        arm_age_reg <= arm_age_reg + 1'b1;
      end

      if (swap_now) begin
        armed_reg     <= 1'b0;
        cur_bank_reg  <= ~cur_bank_reg;
        swap_xing_reg <= s_rec_xing;
        draining_reg  <= 1'b1;
      end

      // Old bank frozen once drained and past late L1As
      if (drain_done) begin
        draining_reg <= 1'b0;
        frozen_reg   <= 1'b1;
      end

      // Release starts the sweep of the frozen bank
      rel_start_reg <= release_now;
      if (release_now) begin
        frozen_reg    <= 1'b0;
        rel_sweep_reg <= 1'b1;
      end else if (rel_sweep_reg & ~rel_start_reg & ~sweep_busy) begin
        rel_sweep_reg <= 1'b0;
      end
    end
  end

  // -------------------------------------------------------------------------
  // Three-bunch counters
  // -------------------------------------------------------------------------
  localparam TRIPLES = 2 * N_BOARDS * 4;

  reg  [`CTC_TRIPLE_W-1:0] triple_reg[0:TRIPLES-1];
  wire                     tb_bank;

  assign tb_bank = bank_of(s_tb_trig, draining_reg, swap_xing_reg, cur_bank_reg);

  genvar tbank;
  genvar tboard;
  genvar tkind;
  generate
    for (tbank = 0; tbank < 2; tbank = tbank + 1) begin : g_triple_bank
      for (tboard = 0; tboard < N_BOARDS; tboard = tboard + 1) begin : g_triple_board
        for (tkind = 0; tkind < 4; tkind = tkind + 1) begin : g_triple_kind
          localparam INDEX = (tbank * N_BOARDS + tboard) * 4 + tkind;
          wire [            4:0] add;
          wire [`CTC_TRIPLE_W:0] sum;
          wire                   hit_bank;
          wire                   clear_bank;

          if (tkind == 3) begin : g_l1a
            assign add = 5'd1;
          end else begin : g_hits
            assign add = s_tb_counts[5*(3*tboard+tkind)+:5];
          end
          assign sum        = {1'b0, triple_reg[INDEX]} + {{(`CTC_TRIPLE_W - 4) {1'b0}}, add};
          assign hit_bank   = ready_reg & s_tb_valid & (tb_bank == tbank);
          assign clear_bank = release_now & (frozen_bank == tbank);

          always @(posedge clk) begin
            if (!rst_n) begin
              triple_reg[INDEX] <= {`CTC_TRIPLE_W{1'b0}};
            end else if (clear_bank) begin
              triple_reg[INDEX] <= {`CTC_TRIPLE_W{1'b0}};
            end else if (hit_bank) begin
              triple_reg[INDEX] <= sum[`CTC_TRIPLE_W] ? TRIPLE_MAX : sum[`CTC_TRIPLE_W-1:0];
            end
          end
        end
      end
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Hits-versus-BCID histogram, one macro per bank
  // -------------------------------------------------------------------------
  reg                      bh1_valid_reg;
  reg                      bh1_bank_reg;
  reg     [BCID_ROW_W-1:0] bh1_row_reg;
  reg     [           3:0] bh1_lane_reg;
  reg     [           4:0] bh1_add_reg;
  reg                      bh2_valid_reg;
  reg                      bh2_bank_reg;
  reg     [BCID_ROW_W-1:0] bh2_row_reg;
  reg     [           3:0] bh2_lane_reg;
  reg     [           4:0] bh2_add_reg;
  reg     [           4:0] board_hits;
  reg     [          15:0] board_map;
  integer                  board;
  reg     [BCID_ROW_W-1:0] bsweep_row_reg;
  reg                      brd_pend_reg;
  reg     [BCID_ROW_W-1:0] brd_row_reg;
  reg                      brd_valid_reg;
  wire    [         255:0] bram_rdata     [0:1];
  reg     [         255:0] bh_wdata;
  wire    [           1:0] bcid_read_rd;
  wire    [           1:0] bcid_blocked;
  wire                     bsweep_go;
  integer                  lane;

  always @(*) begin
    board_map = 16'd0;
    for (board = 0; board < N_BOARDS; board = board + 1) begin
      if (i_hist_board == board[3:0]) begin
        board_map = s_rec[16*board+:16];
      end
    end
  end

  always @(*) begin
    board_hits = popcount16(board_map);
  end

  always @(*) begin
    bh_wdata = bram_rdata[bh2_bank_reg];
    for (lane = 0; lane < 16; lane = lane + 1) begin
      if (bh2_lane_reg == lane[3:0]) begin
        bh_wdata[16*lane+:16] = sat_add16(bram_rdata[bh2_bank_reg][16*lane+:16], bh2_add_reg);
      end
    end
  end

  function [15:0] sat_add16;
    input [15:0] value;
    input [4:0] add;
    reg [16:0] sum;
    begin
      sum       = {1'b0, value} + {12'd0, add};
      sat_add16 = sum[16] ? 16'hFFFF : sum[15:0];
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      bh1_valid_reg  <= 1'b0;
      bh1_bank_reg   <= 1'b0;
      bh1_row_reg    <= {BCID_ROW_W{1'b0}};
      bh1_lane_reg   <= 4'd0;
      bh1_add_reg    <= 5'd0;
      bh2_valid_reg  <= 1'b0;
      bh2_bank_reg   <= 1'b0;
      bh2_row_reg    <= {BCID_ROW_W{1'b0}};
      bh2_lane_reg   <= 4'd0;
      bh2_add_reg    <= 5'd0;
      bcid_sweep_reg <= 2'b00;
      bsweep_row_reg <= {BCID_ROW_W{1'b0}};
      brd_valid_reg  <= 1'b0;
    end else begin
      bh1_valid_reg <= rec_in & (board_hits != 5'd0);
      bh1_bank_reg  <= rec_bank;
      bh1_row_reg   <= rec_bcid[11:4];
      bh1_lane_reg  <= rec_bcid[3:0];
      bh1_add_reg   <= board_hits;
      bh2_valid_reg <= bh1_valid_reg;
      bh2_bank_reg  <= bh1_bank_reg;
      bh2_row_reg   <= bh1_row_reg;
      bh2_lane_reg  <= bh1_lane_reg;
      bh2_add_reg   <= bh1_add_reg;

      if (sweep_start) begin
        bcid_sweep_reg <= sweep_all ? 2'b11 : (frozen_bank ? 2'b10 : 2'b01);
        bsweep_row_reg <= {BCID_ROW_W{1'b0}};
      end else if (bsweep_go) begin
        if (bsweep_row_reg == BCID_LAST_ROW) begin
          bcid_sweep_reg <= 2'b00;
        end
        bsweep_row_reg <= bsweep_row_reg + 1'b1;
      end

      brd_valid_reg <= |bcid_read_rd;
    end
  end

  // Each bank macro serves the active RMW or, when frozen, sweep and readout
  assign bsweep_go = (|bcid_sweep_reg) & ~(|(bcid_blocked & bcid_sweep_reg));

  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bcid_ram
      wire                  rmw_rd;
      wire                  rmw_wr;
      wire                  sweep_wr;
      wire                  enable;
      wire                  write;
      wire [BCID_ROW_W-1:0] ram_addr;
      wire [         255:0] wdata;

      assign rmw_rd = bh1_valid_reg & (bh1_bank_reg == bank);
      assign rmw_wr = bh2_valid_reg & (bh2_bank_reg == bank);
      assign bcid_read_rd[bank] = brd_pend_reg & (frozen_bank == bank) & ~rmw_rd & ~rmw_wr;
      assign bcid_blocked[bank] = rmw_rd | rmw_wr | bcid_read_rd[bank];
      assign sweep_wr = bcid_sweep_reg[bank] & bsweep_go;
      assign enable = (rmw_rd | rmw_wr | sweep_wr | bcid_read_rd[bank]) & rst_n;
      assign write = rmw_wr | sweep_wr;
      assign ram_addr           = rmw_wr ? bh2_row_reg : rmw_rd ? bh1_row_reg :
                                  bcid_read_rd[bank] ? brd_row_reg : bsweep_row_reg;
      assign wdata = rmw_wr ? bh_wdata : {256{1'b0}};

      ctc_ram_sp #(
          .WIDTH (256),
          .DEPTH (BCID_ROWS),
          .ADDR_W(BCID_ROW_W)
      ) u_ram (
          .clk    (clk),
          .i_en   (enable),
          .i_we   (write),
          .i_addr (ram_addr),
          .i_wdata(wdata),
          .o_rdata(bram_rdata[bank])
      );
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Register reads
  // -------------------------------------------------------------------------
  localparam [INDEX_W-1:0] BINS = `CTC_BINS;
  localparam [ROW_W-1:0] BANK_OFFSET = ROWS_PER_BANK[ROW_W-1:0];
  localparam RD_IDLE = 2'd0;
  localparam RD_BCID = 2'd1;
  localparam RD_FINE = 2'd2;

  reg  [              1:0] rd_state_reg;
  reg  [              3:0] rd_lane_reg;
  reg  [              2:0] rd_eng_reg;
  reg                      rd_ack_reg;
  reg  [  `CTC_REG_DW-1:0] rd_data_reg;

  wire [  `CTC_REG_AW-1:0] addr;
  wire                     is_status;
  wire                     is_triple;
  wire                     is_bcid;
  wire                     is_fine;
  wire [  `CTC_REG_AW-1:0] triple_offset;
  wire [  `CTC_REG_AW-1:0] bcid_offset;
  wire [             13:0] fine_offset;
  wire [              7:0] fine_ch;
  wire [              5:0] fine_bin;
  wire [              2:0] fine_eng;
  wire [      LOCAL_W-1:0] fine_local;
  wire [      INDEX_W-1:0] fine_index;
  wire [        ROW_W-1:0] fine_row;
  reg  [  `CTC_REG_DW-1:0] status_data;
  reg  [`CTC_TRIPLE_W-1:0] triple_value;

  assign addr = i_reg_addr;
  assign triple_offset = addr - `CTC_A_TRIPLE;
  assign bcid_offset = addr - `CTC_A_BCID_HIST;
  assign fine_offset = addr[13:0];
  assign is_status     = (addr == `CTC_A_SCAN_STATUS) | (addr == `CTC_A_HIST_LOST_CNT) |
                         (addr == `CTC_A_SWAP_XING);
  assign is_triple = (addr >= `CTC_A_TRIPLE) && (triple_offset < TRIPLE_REGS);
  assign is_bcid = (addr >= `CTC_A_BCID_HIST) && (bcid_offset < `CTC_BCID_BINS);
  assign is_fine = (addr >= `CTC_A_FINE_HIST) && (addr < `CTC_A_ACTIVE);
  assign fine_ch = fine_offset[13:6];
  assign fine_bin = fine_offset[5:0];
  assign fine_eng = fine_ch[2:0];
  assign fine_local = fine_ch[LOCAL_W+2:3];
  assign fine_index    = {{(INDEX_W - LOCAL_W) {1'b0}}, fine_local} * BINS +
                         {{(INDEX_W - 6) {1'b0}}, fine_bin};
  assign fine_row      = (cur_bank_reg ? {ROW_W{1'b0}} : BANK_OFFSET) +
                         {{(ROW_W - INDEX_W + 4) {1'b0}}, fine_index[INDEX_W-1:4]};

  always @(*) begin
    case (addr)
      `CTC_A_SCAN_STATUS:
      status_data = {
        11'd0, lost_sticky_reg, rel_sweep_reg | ~ready_reg, swap_pend_reg, frozen_reg, ready_reg
      };
      `CTC_A_HIST_LOST_CNT: status_data = lost_cnt_reg;
      default: status_data = swap_xing_reg;
    endcase
  end

  always @(*) begin
    triple_value = triple_reg[{frozen_bank, triple_offset[BOARD_W+2:3], triple_offset[2:1]}];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_state_reg <= RD_IDLE;
      rd_lane_reg  <= 4'd0;
      rd_eng_reg   <= 3'd0;
      rd_ack_reg   <= 1'b0;
      rd_data_reg  <= {`CTC_REG_DW{1'b0}};
      brd_pend_reg <= 1'b0;
      brd_row_reg  <= {BCID_ROW_W{1'b0}};
      eng_rd_req   <= {N_ENG{1'b0}};
      eng_rd_row   <= {ROW_W{1'b0}};
    end else begin
      rd_ack_reg  <= 1'b0;
      rd_data_reg <= {`CTC_REG_DW{1'b0}};
      eng_rd_req  <= {N_ENG{1'b0}};
      if (|bcid_read_rd) begin
        brd_pend_reg <= 1'b0;
      end

      case (rd_state_reg)
        RD_IDLE: begin
          if (i_reg_rd) begin
            if (is_status) begin
              rd_ack_reg  <= 1'b1;
              rd_data_reg <= status_data;
            end else if (is_triple) begin
              rd_ack_reg <= 1'b1;
              if (frozen_reg) begin
                rd_data_reg <= triple_offset[0] ? {8'd0, triple_value[23:16]} : triple_value[15:0];
              end
            end else if ((is_bcid | is_fine) & ~frozen_reg) begin
              rd_ack_reg <= 1'b1;
            end else if (is_bcid) begin
              brd_pend_reg <= 1'b1;
              brd_row_reg  <= bcid_offset[11:4];
              rd_lane_reg  <= bcid_offset[3:0];
              rd_state_reg <= RD_BCID;
            end else if (is_fine) begin
              if ((fine_bin >= `CTC_BINS) || ({1'b0, fine_ch} >= N_CH_LIMIT)) begin
                rd_ack_reg <= 1'b1;
              end else begin
                eng_rd_req[fine_eng] <= 1'b1;
                eng_rd_row           <= fine_row;
                rd_lane_reg          <= fine_index[3:0];
                rd_eng_reg           <= fine_eng;
                rd_state_reg         <= RD_FINE;
              end
            end
          end
        end
        RD_BCID: begin
          if (brd_valid_reg) begin
            rd_ack_reg   <= 1'b1;
            rd_data_reg  <= bram_rdata[frozen_bank][{rd_lane_reg, 4'd0}+:16];
            rd_state_reg <= RD_IDLE;
          end
        end
        RD_FINE: begin
          if (eng_rd_valid[rd_eng_reg]) begin
            rd_ack_reg   <= 1'b1;
            rd_data_reg  <= eng_rd_data[{rd_eng_reg, rd_lane_reg, 4'd0}+:16];
            rd_state_reg <= RD_IDLE;
          end
        end
        // Only the three named states after reset
        // verilator coverage_off
        default: rd_state_reg <= RD_IDLE;
        // verilator coverage_on
      endcase
    end
  end

  always @(*) begin
    o_reg_ack   = rd_ack_reg;
    o_reg_rdata = rd_ack_reg ? rd_data_reg : {`CTC_REG_DW{1'b0}};
  end

endmodule

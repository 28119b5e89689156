// =============================================================================
// ctc_derand.v : event slots, descriptor queue and busy
// =============================================================================
`include "ctc_defs.vh"

module ctc_derand #(
    parameter N_BOARDS = 16
) (
    input wire clk,
    input wire rst_n,

    // Time base
    input wire [`CTC_PHASE_W-1:0] i_phase,

    // Released L1As
    input wire                   s_l1a_valid,
    input wire [`CTC_L1ID_W-1:0] s_l1a_l1id,

    // Window records from the matcher
    input  wire                               s_rec_valid,
    output wire                               s_rec_ready,
    input  wire [`CTC_REC_W(16*N_BOARDS)-1:0] s_rec,
    input  wire [        `CTC_REC_FLAG_W-1:0] s_rec_flags,
    input  wire                               s_rec_last,
    input  wire [            `CTC_BCID_W-1:0] s_rec_bcid,
    input  wire                               s_rec_bcid_na,

    // Configuration
    input wire [`CTC_BUSY_THR_W-1:0] i_busy_threshold,

    // Descriptors to the packer
    output wire                      m_desc_valid,
    input  wire                      m_desc_ready,
    output wire [   `CTC_L1ID_W-1:0] m_desc_l1id,
    output wire [   `CTC_BCID_W-1:0] m_desc_bcid,
    output wire [    `CTC_EVF_W-1:0] m_desc_flags,
    output wire [               2:0] m_desc_len,
    output wire [`CTC_SLOT_ID_W-1:0] m_desc_slot,
    output wire [  `CTC_WIN_MAX-1:0] m_desc_keep,
    output wire [  `CTC_WIN_MAX-1:0] m_desc_xing_only,
    output wire [`CTC_RUN_CNT_W-1:0] m_desc_count,

    // Slot reads from the packer
    input  wire                               s_drd_valid,
    input  wire [         `CTC_SLOT_ID_W-1:0] s_drd_slot,
    input  wire [                        2:0] s_drd_pos,
    output wire                               m_drd_valid,
    output wire [`CTC_REC_W(16*N_BOARDS)-1:0] m_drd_rec,
    output wire [        `CTC_REC_FLAG_W-1:0] m_drd_flags,

    // Slot release from the packer
    input wire                      s_free_valid,
    input wire [`CTC_SLOT_ID_W-1:0] s_free_slot,

    // Busy
    output wire o_busy,

    // Status registers
    input  wire                   i_clear,
    input  wire                   i_reg_rd,
    input  wire [`CTC_REG_AW-1:0] i_reg_addr,
    output wire                   o_reg_ack,
    output wire [`CTC_REG_DW-1:0] o_reg_rdata
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam N_CH = 16 * N_BOARDS;
  localparam REC_W = `CTC_REC_W(N_CH);
  localparam SLOTS = `CTC_SLOTS;
  localparam SLOT_W = `CTC_SLOT_ID_W;
  localparam WIN_MAX = `CTC_WIN_MAX;
  localparam L1ID_W = `CTC_L1ID_W;
  localparam BCID_W = `CTC_BCID_W;
  localparam EVF_W = `CTC_EVF_W;
  localparam COUNT_W = `CTC_RUN_CNT_W;
  localparam FREE_W = SLOT_W + 1;

  // Slot storage, one record per word. A slot spans 8 words, so the address
  // is the slot and position side by side and needs no adder before the RAM.
  localparam STORE_W = REC_W + `CTC_REC_FLAG_W;
  localparam STORE_ADDR_W = SLOT_W + 3;
  localparam STORE_DEPTH = 1 << STORE_ADDR_W;

  // Descriptor queue
  localparam DESC_DEPTH = `CTC_DESC_DEPTH;
  localparam DESC_SINGLE = `CTC_DESC_SINGLE;
  localparam DESC_ADDR_W = 7;
  localparam DESC_COUNT_W = DESC_ADDR_W + 1;

  // L1As between the slot decision and their last record. The matcher holds
  // up to 16 L1As in its own queue plus those it is reading, so 32 leaves room.
  localparam PEND_DEPTH = 32;
  localparam PEND_ADDR_W = 5;
  localparam PEND_W = 1 + SLOT_W + L1ID_W;

  // The decision for an L1A released in crossing r is taken at (r,9)
  localparam [`CTC_PHASE_W-1:0] DECIDE_PHASE = 4'd8;

  // ---------------------------------------------------------------------------
  // Descriptor entry layout
  // ---------------------------------------------------------------------------
  // A run entry holds its L1A count in the payload; a slotted entry holds
  // its window length, kept-record masks and slot there instead.
  // Bit 0 marks a run entry.
  localparam D_L1ID_LSB = 1;
  localparam D_BCID_LSB = D_L1ID_LSB + L1ID_W;
  localparam D_FLAGS_LSB = D_BCID_LSB + BCID_W;
  localparam D_PAYLOAD_LSB = D_FLAGS_LSB + EVF_W;
  localparam DESC_W = D_PAYLOAD_LSB + COUNT_W;

  localparam P_LEN_LSB = 0;
  localparam P_KEEP_LSB = 3;
  localparam P_XONLY_LSB = P_KEEP_LSB + WIN_MAX;
  localparam P_SLOT_LSB = P_XONLY_LSB + WIN_MAX;
  localparam P_USED = P_SLOT_LSB + SLOT_W;

  // Record fields
  localparam R_COUNT_LSB = `CTC_REC_COUNT_LSB(N_CH);
  localparam R_TRUNC = `CTC_REC_TRUNC(N_CH);
  localparam R_OVF = `CTC_REC_OVF(N_CH);

  // Sized constants
  localparam [FREE_W-1:0] ALL_FREE = SLOTS;
  localparam [2:0] POS_LIMIT = WIN_MAX;
  localparam [DESC_COUNT_W-1:0] DESC_FULL = DESC_DEPTH;
  localparam [DESC_COUNT_W-1:0] DESC_LAST_FREE = DESC_DEPTH - 1;
  localparam [DESC_COUNT_W-1:0] DESC_RUNS_FROM = DESC_SINGLE;

  // Status register fields
  localparam S_RUN_LOST = 0;
  localparam S_BUSY = 1;
  localparam S_FREE_LSB = 8;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic [SLOT_W-1:0] encode_slot;
    input [SLOTS-1:0] onehot;
    integer i;
    begin
      encode_slot = {SLOT_W{1'b0}};
      for (i = 0; i < SLOTS; i = i + 1) begin
        if (onehot[i]) encode_slot = encode_slot | i[SLOT_W-1:0];
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // L1A capture and slot decision
  // ---------------------------------------------------------------------------
  reg               l1a_wait_reg;
  reg  [L1ID_W-1:0] l1a_l1id_reg;
  reg  [ SLOTS-1:0] free_mask_reg;
  reg  [FREE_W-1:0] free_count_reg;
  reg               busy_reg;

  wire              decide;
  wire              slot_available;
  wire [ SLOTS-1:0] alloc_onehot;
  wire [SLOT_W-1:0] alloc_slot;
  wire              take_slot;
  wire              decide_busy;
  wire [ SLOTS-1:0] free_release;
  wire [ SLOTS-1:0] free_demote;
  wire [ SLOTS-1:0] free_alloc;
  wire [ SLOTS-1:0] free_mask_next;
  wire [FREE_W-1:0] free_count_next;
  wire              demote;
  wire [SLOT_W-1:0] demote_slot;
  wire [SLOT_W-1:0] head_slot;

  assign decide         = l1a_wait_reg & (i_phase == DECIDE_PHASE);
  assign slot_available = |free_mask_reg;
  assign alloc_onehot   = free_mask_reg & (~free_mask_reg + {{(SLOTS - 1) {1'b0}}, 1'b1});
  assign alloc_slot     = encode_slot(alloc_onehot);
  assign take_slot      = decide & slot_available;
  assign decide_busy    = decide & ~slot_available;

  always @(posedge clk) begin
    if (!rst_n) begin
      l1a_wait_reg <= 1'b0;
    end else if (s_l1a_valid) begin
      l1a_wait_reg <= 1'b1;
    end else if (decide) begin
      l1a_wait_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (s_l1a_valid) l1a_l1id_reg <= s_l1a_l1id;
  end

  // Free slots
  assign free_alloc = take_slot ? alloc_onehot : {SLOTS{1'b0}};
  assign free_release = s_free_valid ? ({{(SLOTS - 1) {1'b0}}, 1'b1} << s_free_slot) :
      {SLOTS{1'b0}};
  assign free_demote = demote ? ({{(SLOTS - 1) {1'b0}}, 1'b1} << demote_slot) : {SLOTS{1'b0}};
  assign free_mask_next = (free_mask_reg & ~free_alloc) | free_release | free_demote;
  assign free_count_next = free_count_reg - {{(FREE_W - 1) {1'b0}}, take_slot} +
      {{(FREE_W - 1) {1'b0}}, s_free_valid} + {{(FREE_W - 1) {1'b0}}, demote};

  always @(posedge clk) begin
    if (!rst_n) begin
      free_mask_reg  <= {SLOTS{1'b1}};
      free_count_reg <= ALL_FREE;
      busy_reg       <= 1'b0;
    end else begin
      free_mask_reg  <= free_mask_next;
      free_count_reg <= free_count_next;
      busy_reg       <= free_count_next <= i_busy_threshold;
    end
  end

  assign o_busy = busy_reg & rst_n;

  // ---------------------------------------------------------------------------
  // Decided L1As awaiting their records
  // ---------------------------------------------------------------------------
  reg  [     PEND_W-1:0] pend_mem        [0:PEND_DEPTH-1];
  reg  [PEND_ADDR_W-1:0] pend_wr_ptr_reg;
  reg  [PEND_ADDR_W-1:0] pend_rd_ptr_reg;
  reg  [  PEND_ADDR_W:0] pend_count_reg;

  wire                   pend_valid;
  wire [     PEND_W-1:0] pend_head;
  wire                   head_busy;
  wire [     L1ID_W-1:0] head_l1id;
  wire                   rec_take;
  wire                   rec_done;

  assign pend_valid = pend_count_reg != {(PEND_ADDR_W + 1) {1'b0}};
  assign pend_head  = pend_mem[pend_rd_ptr_reg];
  assign head_busy  = pend_head[PEND_W-1];
  assign head_slot  = pend_head[L1ID_W+:SLOT_W];
  assign head_l1id  = pend_head[0+:L1ID_W];

  always @(posedge clk) begin
    if (decide) pend_mem[pend_wr_ptr_reg] <= {decide_busy, alloc_slot, l1a_l1id_reg};
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pend_wr_ptr_reg <= {PEND_ADDR_W{1'b0}};
      pend_rd_ptr_reg <= {PEND_ADDR_W{1'b0}};
      pend_count_reg  <= {(PEND_ADDR_W + 1) {1'b0}};
    end else begin
      if (decide) pend_wr_ptr_reg <= pend_wr_ptr_reg + 1'b1;
      if (rec_done) pend_rd_ptr_reg <= pend_rd_ptr_reg + 1'b1;
      pend_count_reg <= pend_count_reg + {{PEND_ADDR_W{1'b0}}, decide} -
          {{PEND_ADDR_W{1'b0}}, rec_done};
    end
  end

  // ---------------------------------------------------------------------------
  // Record intake
  // ---------------------------------------------------------------------------
  // A record is taken in every cycle after its L1A's slot decision. Record
  // writes take the storage port first, and a packer read that meets one is
  // held and done in the next cycle the port is free.
  reg  [        2:0] rec_pos_reg;
  reg                acc_nodata_reg;
  reg                acc_dbe_reg;
  reg                acc_sbe_reg;
  reg                acc_trunc_reg;
  reg                acc_ovf_reg;
  reg  [WIN_MAX-1:0] acc_keep_reg;
  reg  [WIN_MAX-1:0] acc_xonly_reg;

  wire               rec_nodata;
  wire               rec_dbe;
  wire               rec_sbe;
  wire               rec_empty;
  wire               rec_keep;
  wire               rec_xonly;
  wire [WIN_MAX-1:0] rec_pos_onehot;
  wire               rec_write;
  wire               fin_nodata;
  wire               fin_dbe;
  wire               fin_sbe;
  wire               fin_trunc;
  wire               fin_ovf;
  wire [WIN_MAX-1:0] fin_keep;
  wire [WIN_MAX-1:0] fin_xonly;
  wire [        2:0] fin_len;

  assign s_rec_ready = rst_n & pend_valid;
  assign rec_take = s_rec_valid & s_rec_ready;
  assign rec_done = rec_take & s_rec_last;

  assign rec_nodata = s_rec_flags[`CTC_REC_FLAG_NODATA];
  assign rec_dbe = s_rec_flags[`CTC_REC_FLAG_DBE];
  assign rec_sbe = s_rec_flags[`CTC_REC_FLAG_SBE];
  assign rec_empty = s_rec[R_COUNT_LSB+:`CTC_COUNT_W] == {`CTC_COUNT_W{1'b0}};

  // Zero suppression is decided here, so suppressed records are never stored
  assign rec_keep = ~rec_empty | rec_nodata | rec_dbe | (s_rec[R_OVF] & ~rec_dbe);
  assign rec_xonly = rec_empty | rec_dbe;
  assign rec_pos_onehot = (rec_pos_reg < POS_LIMIT) ?
      ({{(WIN_MAX - 1) {1'b0}}, 1'b1} << rec_pos_reg) : {WIN_MAX{1'b0}};
  assign rec_write = rec_take & ~head_busy & rec_keep & (rec_pos_reg < POS_LIMIT);

  // Header flags over the window; a double-error record adds DBE only
  assign fin_nodata = acc_nodata_reg | rec_nodata;
  assign fin_dbe = acc_dbe_reg | rec_dbe;
  assign fin_sbe = acc_sbe_reg | rec_sbe;
  assign fin_trunc = acc_trunc_reg | (s_rec[R_TRUNC] & ~rec_dbe);
  assign fin_ovf = acc_ovf_reg | (s_rec[R_OVF] & ~rec_dbe);
  assign fin_keep = acc_keep_reg | (rec_keep ? rec_pos_onehot : {WIN_MAX{1'b0}});
  assign fin_xonly = acc_xonly_reg | (rec_xonly ? rec_pos_onehot : {WIN_MAX{1'b0}});
  assign fin_len = rec_pos_reg + 3'd1;

  always @(posedge clk) begin
    if (!rst_n || rec_done) begin
      rec_pos_reg    <= 3'd0;
      acc_nodata_reg <= 1'b0;
      acc_dbe_reg    <= 1'b0;
      acc_sbe_reg    <= 1'b0;
      acc_trunc_reg  <= 1'b0;
      acc_ovf_reg    <= 1'b0;
      acc_keep_reg   <= {WIN_MAX{1'b0}};
      acc_xonly_reg  <= {WIN_MAX{1'b0}};
    end else if (rec_take) begin
      rec_pos_reg    <= rec_pos_reg + 3'd1;
      acc_nodata_reg <= fin_nodata;
      acc_dbe_reg    <= fin_dbe;
      acc_sbe_reg    <= fin_sbe;
      acc_trunc_reg  <= fin_trunc;
      acc_ovf_reg    <= fin_ovf;
      acc_keep_reg   <= fin_keep;
      acc_xonly_reg  <= fin_xonly;
    end
  end

  // ---------------------------------------------------------------------------
  // Slot storage
  // ---------------------------------------------------------------------------
  // The packer waits for each read before it issues the next, so one held
  // read is enough and a held read never meets a new one.
  reg                     hold_valid_reg;
  reg  [STORE_ADDR_W-1:0] hold_addr_reg;
  reg                     drd_valid_reg;

  wire                    drd_read;
  wire                    read_wanted;
  wire                    read_now;
  wire [STORE_ADDR_W-1:0] write_addr;
  wire [STORE_ADDR_W-1:0] read_addr;
  wire [     STORE_W-1:0] store_rdata;

  assign drd_read    = s_drd_valid & rst_n;
  assign read_wanted = rst_n & (s_drd_valid | hold_valid_reg);
  assign read_now    = read_wanted & ~rec_write;
  assign write_addr  = {head_slot, rec_pos_reg};
  assign read_addr   = hold_valid_reg ? hold_addr_reg : {s_drd_slot, s_drd_pos};

  ctc_ram_sp #(
      .WIDTH (STORE_W),
      .DEPTH (STORE_DEPTH),
      .ADDR_W(STORE_ADDR_W)
  ) u_store (
      .clk    (clk),
      .i_en   (read_wanted | rec_write),
      .i_we   (rec_write),
      .i_addr (rec_write ? write_addr : read_addr),
      .i_wdata({s_rec_flags, s_rec}),
      .o_rdata(store_rdata)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_valid_reg <= 1'b0;
      drd_valid_reg  <= 1'b0;
    end else begin
      hold_valid_reg <= read_wanted & rec_write;
      drd_valid_reg  <= read_now;
    end
  end

  always @(posedge clk) begin
    if (drd_read) hold_addr_reg <= {s_drd_slot, s_drd_pos};
  end

  assign m_drd_valid = drd_valid_reg;
  assign m_drd_rec   = store_rdata[REC_W-1:0];
  assign m_drd_flags = store_rdata[REC_W+:`CTC_REC_FLAG_W];

  // ---------------------------------------------------------------------------
  // Descriptor formation and busy runs
  // ---------------------------------------------------------------------------
  reg  [DESC_COUNT_W-1:0] desc_count_reg;
  reg  [ DESC_ADDR_W-1:0] desc_wr_ptr_reg;
  reg                     tail_run_reg;
  reg  [      L1ID_W-1:0] tail_l1id_reg;
  reg  [      L1ID_W-1:0] tail_next_reg;
  reg  [      BCID_W-1:0] tail_bcid_reg;
  reg  [       EVF_W-1:0] tail_flags_reg;
  reg  [     COUNT_W-1:0] tail_count_reg;
  reg                     run_lost_reg;

  wire                    event_busy;
  wire                    queue_high;
  wire                    queue_full;
  wire                    tail_joinable;
  wire                    push_single;
  wire                    push_run;
  wire                    join_run;
  wire                    desc_push;
  wire [      BCID_W-1:0] event_bcid;
  wire [       EVF_W-1:0] single_flags;
  wire [       EVF_W-1:0] busy_flags;
  wire [     COUNT_W-1:0] single_payload;
  wire [     COUNT_W-1:0] tail_count_inc;
  wire [      DESC_W-1:0] single_entry;
  wire [      DESC_W-1:0] run_entry;
  wire [      DESC_W-1:0] join_entry;
  wire                    desc_we;
  wire [ DESC_ADDR_W-1:0] desc_waddr;
  wire [      DESC_W-1:0] desc_wdata;
  wire                    desc_pop;

  // Enqueue stage. The queue decisions run one cycle after the last record,
  // from registers, so the matcher handshake stays out of the run logic.
  reg                     enq_valid_reg;
  reg                     enq_busy_reg;
  reg  [      SLOT_W-1:0] enq_slot_reg;
  reg  [      L1ID_W-1:0] enq_l1id_reg;
  reg  [      BCID_W-1:0] enq_bcid_reg;
  reg                     enq_bcid_na_reg;
  reg  [             4:0] enq_flags_reg;
  reg  [     WIN_MAX-1:0] enq_keep_reg;
  reg  [     WIN_MAX-1:0] enq_xonly_reg;
  reg  [             2:0] enq_len_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      enq_valid_reg <= 1'b0;
    end else begin
      enq_valid_reg <= rec_done;
    end
  end

  always @(posedge clk) begin
    if (rec_done) begin
      enq_busy_reg    <= head_busy;
      enq_slot_reg    <= head_slot;
      enq_l1id_reg    <= head_l1id;
      enq_bcid_reg    <= s_rec_bcid_na ? {BCID_W{1'b0}} : s_rec_bcid;
      enq_bcid_na_reg <= s_rec_bcid_na;
      enq_flags_reg   <= {fin_nodata, fin_dbe, fin_sbe, fin_trunc, fin_ovf};
      enq_keep_reg    <= fin_keep;
      enq_xonly_reg   <= fin_xonly;
      enq_len_reg     <= fin_len;
    end
  end

  // A slotted event that would take one of the last two entries is sent as a
  // busy event instead and gives its slot back. This keeps the tail a busy
  // entry whenever the queue is full, so a busy L1A can always join it.
  assign demote = enq_valid_reg & ~enq_busy_reg & (desc_count_reg >= DESC_LAST_FREE);

  assign demote_slot = enq_slot_reg;
  assign event_busy = enq_busy_reg | demote;
  assign queue_high = desc_count_reg >= DESC_RUNS_FROM;
  assign queue_full = desc_count_reg == DESC_FULL;
  assign tail_joinable = tail_run_reg & (enq_l1id_reg == tail_next_reg) & ~(&tail_count_reg);

  assign push_single = enq_valid_reg & (~event_busy | ~queue_high);
  assign join_run = enq_valid_reg & event_busy & queue_high & (tail_joinable | queue_full);
  assign push_run = enq_valid_reg & event_busy & queue_high & ~tail_joinable & ~queue_full;
  assign desc_push = push_single | push_run;

  assign event_bcid = enq_bcid_reg;
  assign single_flags = event_busy ? busy_flags : {1'b0, enq_bcid_na_reg, enq_flags_reg};
  assign busy_flags = {1'b1, enq_bcid_na_reg, 5'b00000};
  assign single_payload = event_busy ? {{(COUNT_W - 1) {1'b0}}, 1'b1} :
      {{(COUNT_W - P_USED) {1'b0}}, enq_slot_reg, enq_xonly_reg, enq_keep_reg, enq_len_reg};
  assign tail_count_inc = tail_count_reg + {{(COUNT_W - 1) {1'b0}}, ~(&tail_count_reg)};

  assign single_entry = {single_payload, single_flags, event_bcid, enq_l1id_reg, 1'b0};
  assign run_entry = {{(COUNT_W - 1) {1'b0}}, 1'b1, busy_flags, event_bcid, enq_l1id_reg, 1'b1};
  assign join_entry = {tail_count_inc, tail_flags_reg, tail_bcid_reg, tail_l1id_reg, 1'b1};

  // A join rewrites the tail entry in place
  assign desc_we = rst_n & (desc_push | join_run);
  assign desc_waddr = join_run ? desc_wr_ptr_reg - 1'b1 : desc_wr_ptr_reg;
  assign desc_wdata = join_run ? join_entry : (push_run ? run_entry : single_entry);

  always @(posedge clk) begin
    if (!rst_n) begin
      desc_count_reg  <= {DESC_COUNT_W{1'b0}};
      desc_wr_ptr_reg <= {DESC_ADDR_W{1'b0}};
      tail_run_reg    <= 1'b0;
    end else begin
      desc_count_reg <= desc_count_reg + {{(DESC_COUNT_W - 1) {1'b0}}, desc_push} -
          {{(DESC_COUNT_W - 1) {1'b0}}, desc_pop};
      if (desc_push) begin
        desc_wr_ptr_reg <= desc_wr_ptr_reg + 1'b1;
        tail_run_reg    <= push_run;
      end
    end
  end

  always @(posedge clk) begin
    if (push_run) begin
      tail_l1id_reg  <= enq_l1id_reg;
      tail_next_reg  <= enq_l1id_reg + 1'b1;
      tail_bcid_reg  <= event_bcid;
      tail_flags_reg <= busy_flags;
      tail_count_reg <= {{(COUNT_W - 1) {1'b0}}, 1'b1};
    end else if (join_run) begin
      tail_next_reg  <= tail_next_reg + 1'b1;
      tail_count_reg <= tail_count_inc;
    end
  end

  // ---------------------------------------------------------------------------
  // Descriptor queue and output stage
  // ---------------------------------------------------------------------------
  // The register file output is the packer's descriptor. It is read again
  // only once the packer has taken it, so it holds in between.
  reg  [DESC_COUNT_W-1:0] ram_count_reg;
  reg  [ DESC_ADDR_W-1:0] desc_rd_ptr_reg;
  reg                     out_valid_reg;

  wire                    desc_re;
  wire [      DESC_W-1:0] desc_rdata;
  wire [     COUNT_W-1:0] out_payload;
  wire                    out_busy;

  assign desc_pop = out_valid_reg & m_desc_ready & rst_n;
  assign desc_re  = rst_n & (~out_valid_reg | desc_pop) & (ram_count_reg != {DESC_COUNT_W{1'b0}});

  ctc_ram_1r1w #(
      .WIDTH (DESC_W),
      .DEPTH (DESC_DEPTH),
      .ADDR_W(DESC_ADDR_W)
  ) u_desc (
      .clk    (clk),
      .i_we   (desc_we),
      .i_waddr(desc_waddr),
      .i_wdata(desc_wdata),
      .i_re   (desc_re),
      .i_raddr(desc_rd_ptr_reg),
      .o_rdata(desc_rdata)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      ram_count_reg   <= {DESC_COUNT_W{1'b0}};
      desc_rd_ptr_reg <= {DESC_ADDR_W{1'b0}};
      out_valid_reg   <= 1'b0;
    end else begin
      ram_count_reg <= ram_count_reg + {{(DESC_COUNT_W - 1) {1'b0}}, desc_push} -
          {{(DESC_COUNT_W - 1) {1'b0}}, desc_re};
      if (desc_re) desc_rd_ptr_reg <= desc_rd_ptr_reg + 1'b1;
      if (desc_re) begin
        out_valid_reg <= 1'b1;
      end else if (desc_pop) begin
        out_valid_reg <= 1'b0;
      end
    end
  end

  assign out_payload      = desc_rdata[D_PAYLOAD_LSB+:COUNT_W];
  assign out_busy         = desc_rdata[D_FLAGS_LSB+`CTC_EVF_BUSY];

  assign m_desc_valid     = out_valid_reg & rst_n;
  assign m_desc_l1id      = desc_rdata[D_L1ID_LSB+:L1ID_W];
  assign m_desc_bcid      = desc_rdata[D_BCID_LSB+:BCID_W];
  assign m_desc_flags     = desc_rdata[D_FLAGS_LSB+:EVF_W];
  assign m_desc_len       = out_busy ? 3'd0 : out_payload[P_LEN_LSB+:3];
  assign m_desc_keep      = out_busy ? {WIN_MAX{1'b0}} : out_payload[P_KEEP_LSB+:WIN_MAX];
  assign m_desc_xing_only = out_busy ? {WIN_MAX{1'b0}} : out_payload[P_XONLY_LSB+:WIN_MAX];
  assign m_desc_slot      = out_busy ? {SLOT_W{1'b0}} : out_payload[P_SLOT_LSB+:SLOT_W];
  assign m_desc_count     = out_busy ? out_payload : {{(COUNT_W - 1) {1'b0}}, 1'b1};

  // ---------------------------------------------------------------------------
  // Busy event count and run loss
  // ---------------------------------------------------------------------------
  reg  [`CTC_REG_DW-1:0] busy_events_reg;
  wire [`CTC_REG_DW-1:0] busy_events_base;
  wire [            1:0] busy_events_add;
  wire [  `CTC_REG_DW:0] busy_events_sum;

  assign busy_events_base = i_clear ? {`CTC_REG_DW{1'b0}} : busy_events_reg;
  assign busy_events_add = {1'b0, decide_busy} + {1'b0, demote};
  assign busy_events_sum = {1'b0, busy_events_base} + {{(`CTC_REG_DW - 1) {1'b0}}, busy_events_add};

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_events_reg <= {`CTC_REG_DW{1'b0}};
      run_lost_reg    <= 1'b0;
    end else begin
      busy_events_reg <= busy_events_sum[`CTC_REG_DW] ? {`CTC_REG_DW{1'b1}} :
          busy_events_sum[`CTC_REG_DW-1:0];
      if (join_run & ~tail_joinable) begin
        run_lost_reg <= 1'b1;
      end else if (i_clear) begin
        run_lost_reg <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Status registers
  // ---------------------------------------------------------------------------
  reg                    reg_ack_reg;
  reg  [`CTC_REG_DW-1:0] reg_rdata_reg;

  wire                   read_status;
  wire                   read_busy_events;
  reg  [`CTC_REG_DW-1:0] status_word;

  assign read_status = i_reg_rd & (i_reg_addr == `CTC_A_READOUT_STATUS);
  assign read_busy_events = i_reg_rd & (i_reg_addr == `CTC_A_BUSY_EVENT_CNT);

  always @(*) begin
    status_word                     = {`CTC_REG_DW{1'b0}};
    status_word[S_RUN_LOST]         = run_lost_reg;
    status_word[S_BUSY]             = busy_reg;
    status_word[S_FREE_LSB+:FREE_W] = free_count_reg;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      reg_ack_reg   <= 1'b0;
      reg_rdata_reg <= {`CTC_REG_DW{1'b0}};
    end else begin
      reg_ack_reg <= read_status | read_busy_events;
      if (read_status) begin
        reg_rdata_reg <= status_word;
      end else if (read_busy_events) begin
        reg_rdata_reg <= busy_events_reg;
      end else begin
        reg_rdata_reg <= {`CTC_REG_DW{1'b0}};
      end
    end
  end

  assign o_reg_ack   = reg_ack_reg;
  assign o_reg_rdata = reg_rdata_reg;

endmodule

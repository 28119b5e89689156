// =============================================================================
// ctc_derand.v : event slots, descriptor queue and busy
// =============================================================================
`include "ctc_defs.vh"

module ctc_derand #(
    parameter N_BOARDS    = 16,
    parameter BUFFER_ROWS = 16
) (
    input wire clk,
    input wire rst_n,

    // Time base
    input wire [`CTC_PHASE_W-1:0] i_phase,

    // Released L1As
    input wire                   s_l1a_valid,
    input wire [`CTC_L1ID_W-1:0] s_l1a_l1id,

    // Released stream requests
    input wire                        s_str_valid,
    input wire [`CTC_FRAME_NUM_W-1:0] s_str_num,

    // Released regional readout requests
    input wire                         s_r3_valid,
    input wire [ `CTC_R3_NUM_W-1:0]    s_r3_num,
    input wire [`CTC_R3_MASK_W-1:0]    s_r3_mask,
    input wire                         s_r3_floss,

    // Window records from the matcher
    input  wire                               s_rec_valid,
    output wire                               s_rec_ready,
    input  wire [`CTC_REC_W(16*N_BOARDS)-1:0] s_rec,
    input  wire [        `CTC_REC_FLAG_W-1:0] s_rec_flags,
    input  wire                               s_rec_last,
    input  wire [            `CTC_BCID_W-1:0] s_rec_bcid,
    input  wire                               s_rec_bcid_na,

    // Configuration
    input wire [    `CTC_BUSY_THR_W-1:0] i_busy_threshold,
    input wire [`CTC_STREAM_SLOTS_W-1:0] i_stream_slots,
    input wire [  `CTC_R3_BUFFERS_W-1:0] i_r3_buffers,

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
    output wire                      m_desc_frame,

    // Packet descriptors to the packer
    output wire                          m_pkt_valid,
    input  wire                          m_pkt_ready,
    output wire [   `CTC_R3_NUM_W-1:0]   m_pkt_num,
    output wire [  `CTC_R3_MASK_W-1:0]   m_pkt_mask,
    output wire [     `CTC_BCID_W-1:0]   m_pkt_bcid,
    output wire [      `CTC_PKF_W-1:0]   m_pkt_flags,
    output wire [     `CTC_COUNT_W-1:0]   m_pkt_count,
    output wire [   `CTC_R3_BUF_W-1:0]   m_pkt_buf,

    // Slot reads from the packer
    input  wire                               s_drd_valid,
    input  wire                               s_drd_buf,
    input  wire [         `CTC_SLOT_ID_W-1:0] s_drd_slot,
    input  wire [                        2:0] s_drd_pos,
    output wire                               m_drd_valid,
    output wire [`CTC_REC_W(16*N_BOARDS)-1:0] m_drd_rec,
    output wire [        `CTC_REC_FLAG_W-1:0] m_drd_flags,

    // Slot release and header-0 transfers from the packer
    input wire                      s_free_valid,
    input wire [`CTC_SLOT_ID_W-1:0] s_free_slot,
    input wire                      s_start_valid,

    // Buffer release from the packer
    input wire                     s_pfree_valid,
    input wire [`CTC_R3_BUF_W-1:0] s_pfree_buf,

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
  localparam SLOT_W = `CTC_SLOT_ID_W;
  localparam WIN_MAX = `CTC_WIN_MAX;
  localparam L1ID_W = `CTC_L1ID_W;
  localparam FREE_W = SLOT_W + 1;
  localparam REG_DW = `CTC_REG_DW;

  // Slot store, one record per row. A slot spans 8 rows, so the address is
  // the slot and position side by side and needs no adder before the RAM.
  // The single-record buffers take the rows after the slots.
  localparam STORE_W = REC_W + `CTC_REC_FLAG_W;
  localparam SLOT_ADDR_W = SLOT_W + 3;
  localparam SLOT_ROWS = 1 << SLOT_ADDR_W;
  localparam STORE_ADDR_W = $clog2(SLOT_ROWS + BUFFER_ROWS);

  // Requests from release to their last record. The matcher holds up to 16
  // in its own queue plus those it is reading, so 32 leaves room.
  localparam PEND_DEPTH = 32;
  localparam PEND_ADDR_W = 5;
  localparam PEND_COUNT_W = PEND_ADDR_W + 1;

  // Record fields
  localparam R_COUNT_LSB = `CTC_REC_COUNT_LSB(N_CH);
  localparam R_TRUNC = `CTC_REC_TRUNC(N_CH);
  localparam R_OVF = `CTC_REC_OVF(N_CH);

  localparam [2:0] POS_LIMIT = WIN_MAX;
  localparam [PEND_COUNT_W-1:0] ONE_PEND = {{PEND_ADDR_W{1'b0}}, 1'b1};

  // Status register fields
  localparam S_RUN_LOST = 0;
  localparam S_BUSY = 1;
  localparam S_STREAM_LOST = 2;
  localparam S_FREE_LSB = 8;

  // ---------------------------------------------------------------------------
  // Request queue
  // ---------------------------------------------------------------------------
  // Requests enter in release order and keep it. A request is decided at the
  // queue's decision pointer and its records are taken at the read pointer,
  // so a decision that waits holds back every one behind it.
  reg  [      L1ID_W-1:0] pend_id_mem         [0:PEND_DEPTH-1];
  reg  [  PEND_DEPTH-1:0] pend_frame_reg;
  reg  [  PEND_DEPTH-1:0] pend_drop_reg;
  reg  [  PEND_DEPTH-1:0] pend_lost_reg;
  reg  [      SLOT_W-1:0] pend_slot_mem       [0:PEND_DEPTH-1];
  reg  [ PEND_ADDR_W-1:0] pend_wr_ptr_reg;
  reg  [ PEND_ADDR_W-1:0] pend_dec_ptr_reg;
  reg  [ PEND_ADDR_W-1:0] pend_rd_ptr_reg;
  reg  [PEND_COUNT_W-1:0] pend_count_reg;
  reg  [PEND_COUNT_W-1:0] pend_wait_count_reg;

  wire                    arrive;
  wire                    arrive_frame;
  wire [      L1ID_W-1:0] arrive_id;
  wire                    undecided;
  wire                    decide;
  wire                    take_slot;
  wire [      SLOT_W-1:0] alloc_slot;
  wire                    decide_busy;
  wire                    lost_flag;
  wire                    pend_valid;
  wire                    head_frame;
  wire                    head_drop;
  wire                    head_lost;
  wire [      SLOT_W-1:0] head_slot;
  wire [      L1ID_W-1:0] head_id;
  wire                    rec_take;
  wire                    rec_done;

  // A stream request arrives at (r,1) and an L1A at (r,3), never together
  assign arrive       = rst_n & (s_l1a_valid | s_str_valid);
  assign arrive_frame = s_str_valid;
  assign arrive_id    = s_str_valid ? s_str_num : s_l1a_l1id;
  assign undecided    = pend_wait_count_reg != {PEND_COUNT_W{1'b0}};
  assign pend_valid   = pend_count_reg != pend_wait_count_reg;
  assign head_frame   = pend_frame_reg[pend_rd_ptr_reg];
  assign head_drop    = pend_drop_reg[pend_rd_ptr_reg];
  assign head_lost    = pend_lost_reg[pend_rd_ptr_reg];
  assign head_slot    = pend_slot_mem[pend_rd_ptr_reg];
  assign head_id      = pend_id_mem[pend_rd_ptr_reg];

  always @(posedge clk) begin
    if (arrive) begin
      pend_id_mem[pend_wr_ptr_reg]    <= arrive_id;
      pend_frame_reg[pend_wr_ptr_reg] <= arrive_frame;
    end
    if (decide) begin
      pend_drop_reg[pend_dec_ptr_reg] <= ~take_slot;
      pend_lost_reg[pend_dec_ptr_reg] <= lost_flag;
      pend_slot_mem[pend_dec_ptr_reg] <= alloc_slot;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pend_wr_ptr_reg     <= {PEND_ADDR_W{1'b0}};
      pend_dec_ptr_reg    <= {PEND_ADDR_W{1'b0}};
      pend_rd_ptr_reg     <= {PEND_ADDR_W{1'b0}};
      pend_count_reg      <= {PEND_COUNT_W{1'b0}};
      pend_wait_count_reg <= {PEND_COUNT_W{1'b0}};
    end else begin
      if (arrive) pend_wr_ptr_reg <= pend_wr_ptr_reg + 1'b1;
      if (decide) pend_dec_ptr_reg <= pend_dec_ptr_reg + 1'b1;
      if (rec_done) pend_rd_ptr_reg <= pend_rd_ptr_reg + 1'b1;
      pend_count_reg <= pend_count_reg + (arrive ? ONE_PEND : {PEND_COUNT_W{1'b0}}) -
          (rec_done ? ONE_PEND : {PEND_COUNT_W{1'b0}});
      pend_wait_count_reg <= pend_wait_count_reg + (arrive ? ONE_PEND : {PEND_COUNT_W{1'b0}}) -
          (decide ? ONE_PEND : {PEND_COUNT_W{1'b0}});
    end
  end

  // ---------------------------------------------------------------------------
  // Slot decisions
  // ---------------------------------------------------------------------------
  wire              demote;
  wire [SLOT_W-1:0] demote_slot;
  wire [FREE_W-1:0] free_count;
  wire              busy;
  wire              stream_lost;
  wire [REG_DW-1:0] lost_count;

  ctc_derand_slots u_slots (
      .clk             (clk),
      .rst_n           (rst_n),
      .i_phase         (i_phase),
      .s_req_valid     (undecided),
      .s_req_frame     (pend_frame_reg[pend_dec_ptr_reg]),
      .o_decide        (decide),
      .o_take          (take_slot),
      .o_slot          (alloc_slot),
      .o_busy_event    (decide_busy),
      .o_lost_flag     (lost_flag),
      .s_free_valid    (s_free_valid),
      .s_free_slot     (s_free_slot),
      .s_demote_valid  (demote),
      .s_demote_slot   (demote_slot),
      .s_start_valid   (s_start_valid),
      .i_busy_threshold(i_busy_threshold),
      .i_stream_slots  (i_stream_slots),
      .i_clear         (i_clear),
      .o_busy          (busy),
      .o_free_count    (free_count),
      .o_stream_lost   (stream_lost),
      .o_lost_count    (lost_count)
  );

  assign o_busy = busy;

  // ---------------------------------------------------------------------------
  // Record intake
  // ---------------------------------------------------------------------------
  // A record is taken in every cycle after its request's slot decision.
  // Records of a busy L1A or a lost frame are dropped.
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
  assign rec_write = rec_take & ~head_drop & rec_keep & (rec_pos_reg < POS_LIMIT);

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
  // Slot store
  // ---------------------------------------------------------------------------
  // A slot is read only after its descriptor is queued, so no read meets a
  // write of its word.
  reg                     drd_valid_reg;

  wire                    drd_read;
  wire [STORE_ADDR_W-1:0] write_addr;
  wire [STORE_ADDR_W-1:0] read_addr;
  wire [     STORE_W-1:0] store_rdata;

  assign drd_read = s_drd_valid & rst_n;

  generate
    if (STORE_ADDR_W > SLOT_ADDR_W) begin : g_addr_pad
      assign write_addr = {{(STORE_ADDR_W - SLOT_ADDR_W) {1'b0}}, head_slot, rec_pos_reg};
      assign read_addr  = {{(STORE_ADDR_W - SLOT_ADDR_W) {1'b0}}, s_drd_slot, s_drd_pos};
    end else begin : g_addr_slots
      assign write_addr = {head_slot, rec_pos_reg};
      assign read_addr  = {s_drd_slot, s_drd_pos};
    end
  endgenerate

  ctc_derand_store #(
      .WIDTH      (STORE_W),
      .SLOT_ROWS  (SLOT_ROWS),
      .BUFFER_ROWS(BUFFER_ROWS)
  ) u_store (
      .clk    (clk),
      .rst_n  (rst_n),
      .i_we   (rec_write),
      .i_waddr(write_addr),
      .i_wdata({s_rec_flags, s_rec}),
      .i_re   (drd_read),
      .i_raddr(read_addr),
      .o_rdata(store_rdata)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      drd_valid_reg <= 1'b0;
    end else begin
      drd_valid_reg <= drd_read;
    end
  end

  assign m_drd_valid = drd_valid_reg;
  assign m_drd_rec   = store_rdata[REC_W-1:0];
  assign m_drd_flags = store_rdata[REC_W+:`CTC_REC_FLAG_W];

  // ---------------------------------------------------------------------------
  // Descriptor queue
  // ---------------------------------------------------------------------------
  // A lost frame sends no word, so it gets no descriptor
  wire enq_valid;
  wire run_lost;

  assign enq_valid = rec_done & ~(head_frame & head_drop);

  ctc_derand_queue u_queue (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_enq_valid     (enq_valid),
      .s_enq_busy      (head_drop),
      .s_enq_frame     (head_frame),
      .s_enq_lost      (head_lost),
      .s_enq_slot      (head_slot),
      .s_enq_l1id      (head_id),
      .s_enq_bcid      (s_rec_bcid),
      .s_enq_bcid_na   (s_rec_bcid_na & ~head_frame),
      .s_enq_flags     ({fin_nodata, fin_dbe, fin_sbe, fin_trunc, fin_ovf}),
      .s_enq_keep      (fin_keep),
      .s_enq_xing_only (fin_xonly),
      .s_enq_len       (fin_len),
      .o_demote        (demote),
      .o_demote_slot   (demote_slot),
      .m_desc_valid    (m_desc_valid),
      .m_desc_ready    (m_desc_ready),
      .m_desc_l1id     (m_desc_l1id),
      .m_desc_bcid     (m_desc_bcid),
      .m_desc_flags    (m_desc_flags),
      .m_desc_len      (m_desc_len),
      .m_desc_slot     (m_desc_slot),
      .m_desc_keep     (m_desc_keep),
      .m_desc_xing_only(m_desc_xing_only),
      .m_desc_count    (m_desc_count),
      .m_desc_frame    (m_desc_frame),
      .i_clear         (i_clear),
      .o_run_lost      (run_lost)
  );

  // ---------------------------------------------------------------------------
  // Busy event count
  // ---------------------------------------------------------------------------
  reg  [REG_DW-1:0] busy_events_reg;
  wire [REG_DW-1:0] busy_events_base;
  wire [       1:0] busy_events_add;
  wire [  REG_DW:0] busy_events_sum;

  assign busy_events_base = i_clear ? {REG_DW{1'b0}} : busy_events_reg;
  assign busy_events_add  = {1'b0, decide_busy} + {1'b0, demote};
  assign busy_events_sum  = {1'b0, busy_events_base} + {{(REG_DW - 1) {1'b0}}, busy_events_add};

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_events_reg <= {REG_DW{1'b0}};
    end else begin
      busy_events_reg <= busy_events_sum[REG_DW] ? {REG_DW{1'b1}} : busy_events_sum[REG_DW-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Status registers
  // ---------------------------------------------------------------------------
  reg               reg_ack_reg;
  reg  [REG_DW-1:0] reg_rdata_reg;

  wire              read_status;
  wire              read_busy_events;
  wire              read_lost_frames;
  reg  [REG_DW-1:0] status_word;

  assign read_status = i_reg_rd & (i_reg_addr == `CTC_A_READOUT_STATUS);
  assign read_busy_events = i_reg_rd & (i_reg_addr == `CTC_A_BUSY_EVENT_CNT);
  assign read_lost_frames = i_reg_rd & (i_reg_addr == `CTC_A_STREAM_LOST_CNT);

  always @(*) begin
    status_word                     = {REG_DW{1'b0}};
    status_word[S_RUN_LOST]         = run_lost;
    status_word[S_BUSY]             = busy;
    status_word[S_STREAM_LOST]      = stream_lost;
    status_word[S_FREE_LSB+:FREE_W] = free_count;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      reg_ack_reg   <= 1'b0;
      reg_rdata_reg <= {REG_DW{1'b0}};
    end else begin
      reg_ack_reg <= read_status | read_busy_events | read_lost_frames;
      if (read_status) begin
        reg_rdata_reg <= status_word;
      end else if (read_busy_events) begin
        reg_rdata_reg <= busy_events_reg;
      end else if (read_lost_frames) begin
        reg_rdata_reg <= lost_count;
      end else begin
        reg_rdata_reg <= {REG_DW{1'b0}};
      end
    end
  end

  assign m_pkt_valid = 1'b0;
  assign m_pkt_num   = {`CTC_R3_NUM_W{1'b0}};
  assign m_pkt_mask  = {`CTC_R3_MASK_W{1'b0}};
  assign m_pkt_bcid  = {`CTC_BCID_W{1'b0}};
  assign m_pkt_flags = {`CTC_PKF_W{1'b0}};
  assign m_pkt_count = {`CTC_COUNT_W{1'b0}};
  assign m_pkt_buf   = {`CTC_R3_BUF_W{1'b0}};

  assign o_reg_ack   = reg_ack_reg;
  assign o_reg_rdata = reg_rdata_reg;

endmodule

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

    // Admission to the matcher, one bit per request kind
    output wire [2:0] o_admit,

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

  // Admitted requests from release to their last record. At most 16 are
  // held, and the pointers wrap at twice that so that a tag compares without
  // ambiguity.
  localparam PEND_ADDR_W = `CTC_PEND_ADDR_W;
  localparam PEND_DEPTH = 1 << PEND_ADDR_W;
  localparam PEND_COUNT_W = PEND_ADDR_W + 1;
  localparam [PEND_DEPTH-1:0] ONE_PLACE = {{(PEND_DEPTH - 1) {1'b0}}, 1'b1};

  // Admitted requests with records still to come, which covers every entry
  // of the matcher's request queue
  localparam ADMIT_COUNT_W = 5;
  localparam [ADMIT_COUNT_W-1:0] ADMIT_LIMIT = 16;
  localparam ADMIT_STR = 0;
  localparam ADMIT_L1A = 1;
  localparam ADMIT_R3 = 2;

  // Record fields
  localparam R_COUNT_LSB = `CTC_REC_COUNT_LSB(N_CH);
  localparam R_TRUNC = `CTC_REC_TRUNC(N_CH);
  localparam R_OVF = `CTC_REC_OVF(N_CH);

  // Regional request buffers and packets
  localparam BUFFERS = `CTC_R3_BUFFERS;
  localparam BUF_W = `CTC_R3_BUF_W;
  localparam BUF_COUNT_W = `CTC_R3_BUFFERS_W;
  localparam NUM_W = `CTC_R3_NUM_W;
  localparam MASK_W = `CTC_R3_MASK_W;
  localparam BCID_W = `CTC_BCID_W;
  localparam PKF_W = `CTC_PKF_W;
  localparam COUNT_W = `CTC_COUNT_W;
  localparam PKT_DEPTH = `CTC_R3_QUEUE_DEPTH;
  localparam PKT_ADDR_W = 4;
  localparam PKT_COUNT_W = PKT_ADDR_W + 1;

  localparam [BUFFERS-1:0] ONE_BUFFER = {{(BUFFERS - 1) {1'b0}}, 1'b1};
  localparam [BUF_COUNT_W-1:0] ALL_BUFFERS = BUFFERS;

  // Region count tree
  localparam BOARD_COUNT_W = 5;
  localparam GROUPS = (N_BOARDS + 3) / 4;
  localparam GROUP_COUNT_W = 7;

  // Packet descriptor layout
  localparam P_BUF_LSB = 0;
  localparam P_NUM_LSB = P_BUF_LSB + BUF_W;
  localparam P_MASK_LSB = P_NUM_LSB + NUM_W;
  localparam P_BCID_LSB = P_MASK_LSB + MASK_W;
  localparam P_FLAGS_LSB = P_BCID_LSB + BCID_W;
  localparam PKT_FIELD_W = P_FLAGS_LSB + PKF_W;
  localparam PKT_W = PKT_FIELD_W + COUNT_W;

  localparam [2:0] POS_LIMIT = WIN_MAX;
  localparam [STORE_ADDR_W-1:0] BUFFER_BASE = SLOT_ROWS;

  // Status register fields
  localparam S_RUN_LOST = 0;
  localparam S_BUSY = 1;
  localparam S_STREAM_LOST = 2;
  localparam S_R3_LOST = 3;
  localparam S_REFUSED = 4;
  localparam S_FREE_LSB = 8;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic [BUF_W-1:0] encode_buffer;
    input [BUFFERS-1:0] onehot;
    integer i;
    begin
      encode_buffer = {BUF_W{1'b0}};
      for (i = 0; i < BUFFERS; i = i + 1) begin
        if (onehot[i]) encode_buffer = encode_buffer | i[BUF_W-1:0];
      end
    end
  endfunction

  function automatic [BOARD_COUNT_W-1:0] count_board;
    input [15:0] bits;
    integer i;
    begin
      count_board = {BOARD_COUNT_W{1'b0}};
      for (i = 0; i < 16; i = i + 1) begin
        count_board = count_board + {{(BOARD_COUNT_W - 1) {1'b0}}, bits[i]};
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Request queue
  // ---------------------------------------------------------------------------
  // Admitted requests enter in release order and keep it. A request is
  // decided at the queue's decision pointer and its records are taken at the
  // read pointer, so a decision that waits holds back every one behind it. A
  // wrong-phase strobe can bring a stream request, an L1A and a regional
  // request into one cycle, and they then enter in that order, as in the
  // matcher's queue. An entry is marked due at its decision phase or once its
  // release crossing has ended, whichever comes first, and keeps the mark.
  // Refused requests wait in a queue of their own, each tagged with its
  // place among the admitted ones.
  reg  [      L1ID_W-1:0] pend_id_mem         [0:PEND_DEPTH-1];
  reg  [      MASK_W-1:0] pend_mask_mem       [0:PEND_DEPTH-1];
  reg  [      SLOT_W-1:0] pend_slot_mem       [0:PEND_DEPTH-1];
  reg  [  PEND_DEPTH-1:0] pend_frame_reg;
  reg  [  PEND_DEPTH-1:0] pend_r3_reg;
  reg  [  PEND_DEPTH-1:0] pend_pair_reg;
  reg  [  PEND_DEPTH-1:0] pend_floss_reg;
  reg  [  PEND_DEPTH-1:0] pend_drop_reg;
  reg  [  PEND_DEPTH-1:0] pend_lost_reg;
  reg  [  PEND_DEPTH-1:0] pend_due_reg;
  reg                     crossing_start_reg;
  reg  [ PEND_ADDR_W-1:0] pend_wr_ptr_reg;
  reg  [ PEND_ADDR_W-1:0] pend_dec_ptr_reg;
  reg  [ PEND_ADDR_W-1:0] pend_rd_ptr_reg;
  reg  [PEND_COUNT_W-1:0] pend_count_reg;
  reg  [PEND_COUNT_W-1:0] pend_wait_count_reg;

  wire                    str_arrive;
  wire                    l1a_arrive;
  wire                    r3_arrive;
  wire [             1:0] arrive_count;
  wire [  PEND_DEPTH-1:0] pend_wr_place;
  wire [  PEND_DEPTH-1:0] pend_dec_place;
  wire [  PEND_DEPTH-1:0] wr_place_1;
  wire [  PEND_DEPTH-1:0] wr_place_2;
  wire [  PEND_DEPTH-1:0] dec_place_1;
  wire [             2:0] lane_valid;
  wire [             2:0] lane_frame;
  wire [             2:0] lane_r3;
  wire [             2:0] lane_pair;
  wire [             2:0] lane_overdue;
  wire                    crossing_start;
  wire                    l1a_phase;
  wire                    frame_phase;
  wire [  PEND_DEPTH-1:0] phase_due;
  wire [  PEND_DEPTH-1:0] lane0_place;
  wire [  PEND_DEPTH-1:0] lane1_place;
  wire [  PEND_DEPTH-1:0] lane2_place;
  wire [  PEND_DEPTH-1:0] arrive_place;
  wire [  PEND_DEPTH-1:0] r3_place;
  wire [  PEND_DEPTH-1:0] pair_place;
  wire [  PEND_DEPTH-1:0] overdue_place;
  wire [  PEND_DEPTH-1:0] decide_place;
  wire [  PEND_DEPTH-1:0] r3_decide_place;
  wire                    undecided;
  wire                    decide;
  wire                    take_slot;
  wire [      SLOT_W-1:0] alloc_slot;
  wire                    decide_busy;
  wire                    lost_flag;
  wire                    next_frame;
  wire                    next_r3;
  wire                    next_pair;
  wire                    next_due;
  wire                    r3_decide;
  wire [  PEND_DEPTH-1:0] r3_dec_place;
  wire                    r3_take;
  wire [      SLOT_W-1:0] r3_buf;
  wire                    r3_lost_flag;
  wire                    r3_floss_flag;
  wire [             1:0] decide_count;
  wire                    pend_valid;
  wire                    pend_undecided;
  wire                    head_frame;
  wire                    head_r3;
  wire                    head_drop;
  wire                    head_lost;
  wire                    head_floss;
  wire                    next_refused;
  wire                    r3_refused;
  wire                    r3_floss;
  wire [      SLOT_W-1:0] head_slot;
  wire [      MASK_W-1:0] head_mask;
  wire [      L1ID_W-1:0] head_id;
  wire                    rec_take;
  wire                    rec_done;
  wire                    run_done;

  reg                     dec_frame_reg;
  reg                     dec_r3_reg;
  reg                     dec_pair_reg;
  reg                     dec_due_reg;
  reg                     dec_floss_reg;
  reg                     dec_second_floss_reg;

  assign str_arrive   = rst_n & s_str_valid;
  assign l1a_arrive   = rst_n & s_l1a_valid;
  assign r3_arrive    = rst_n & s_r3_valid;
  assign pend_wr_place  = ONE_PLACE << pend_wr_ptr_reg;
  assign pend_dec_place = ONE_PLACE << pend_dec_ptr_reg;
  assign wr_place_1     = {pend_wr_place[PEND_DEPTH-2:0], pend_wr_place[PEND_DEPTH-1]};
  assign wr_place_2     = {pend_wr_place[PEND_DEPTH-3:0], pend_wr_place[PEND_DEPTH-1:PEND_DEPTH-2]};
  assign dec_place_1    = {pend_dec_place[PEND_DEPTH-2:0], pend_dec_place[PEND_DEPTH-1]};

  // Decision order. The oldest refused request goes first once its tag is
  // the decision pointer, that is once every admitted request ahead of it
  // is decided. A pair bit marks an L1A with an R3 right behind it, which
  // lies in the refused queue when it was refused.
  wire                   ref_valid;
  wire [PEND_ADDR_W-1:0] ref_tag;
  wire                   ref_frame;
  wire                   ref_r3;
  wire                   ref_pair;
  wire                   ref_due;
  wire                   ref_floss;
  wire [     L1ID_W-1:0] ref_id;
  wire                   ref_second_floss;
  wire                   ref_behind;
  wire                   r3_from_ref;
  wire [            1:0] ref_decided;

  assign pend_undecided = pend_wait_count_reg != {PEND_COUNT_W{1'b0}};
  assign next_refused   = ref_valid & (ref_tag == pend_dec_ptr_reg);
  assign ref_behind     = ref_valid & (ref_tag == pend_dec_ptr_reg + 1'b1);
  assign undecided      = next_refused | pend_undecided;
  assign next_frame     = next_refused ? ref_frame : dec_frame_reg;
  assign next_r3        = next_refused ? ref_r3 : dec_r3_reg;
  assign next_pair      = next_refused ? ref_pair : dec_pair_reg;
  assign next_due       = next_refused ? ref_due : (dec_due_reg | crossing_start);

  assign pend_valid = pend_count_reg != pend_wait_count_reg;
  assign head_frame = pend_frame_reg[pend_rd_ptr_reg];
  assign head_r3    = pend_r3_reg[pend_rd_ptr_reg];
  assign head_drop  = pend_drop_reg[pend_rd_ptr_reg];
  assign head_lost  = pend_lost_reg[pend_rd_ptr_reg];
  assign head_floss = pend_floss_reg[pend_rd_ptr_reg];
  assign head_slot  = pend_slot_mem[pend_rd_ptr_reg];
  assign head_mask  = pend_mask_mem[pend_rd_ptr_reg];
  assign head_id    = pend_id_mem[pend_rd_ptr_reg];

  // A regional request is decided with the L1A of its crossing, right after
  // it, or alone in the L1A decision cycle when its crossing has no L1A
  assign r3_decide = (undecided & next_r3 & (next_due | l1a_phase)) |
      (decide & ~next_frame & next_pair);
  assign r3_from_ref = next_r3 ? next_refused : (next_refused | ref_behind);
  assign r3_dec_place = next_r3 ? pend_dec_place : dec_place_1;
  assign r3_refused = r3_from_ref;
  assign r3_floss = r3_from_ref ? ((next_refused & ~next_r3) ? ref_second_floss : ref_floss) :
      (next_r3 ? dec_floss_reg : dec_second_floss_reg);
  assign decide_count = {1'b0, decide & ~next_refused} + {1'b0, r3_decide & ~r3_from_ref};
  assign ref_decided = {1'b0, decide & next_refused} + {1'b0, r3_decide & r3_from_ref};

  // Arrival lanes. Lane k carries the k-th request of the cycle and writes
  // the entry k places after the write pointer, so each entry takes its
  // arrival from one lane and no adder sits before the enables.
  assign lane_valid[0] = str_arrive | l1a_arrive | r3_arrive;
  assign lane_valid[1] = (str_arrive & l1a_arrive) | (str_arrive & r3_arrive) |
      (l1a_arrive & r3_arrive);
  assign lane_valid[2] = str_arrive & l1a_arrive & r3_arrive;


  // Admission. Lane k is admitted while fewer than 16 - k admitted requests
  // still wait for records, so the requests ahead of it in the cycle count.
  // Refused lanes are always the last of the cycle. A refused request goes
  // to the refused queue for its outcome and gets no reads from the matcher.
  reg  [ADMIT_COUNT_W-1:0] admit_count_reg;
  reg                      refused_reg;

  wire [              2:0] lane_admit;
  wire [              2:0] lane_kept;
  wire [              2:0] lane_refused;
  wire [              1:0] admit_arrive_count;
  wire                     refuse_event;

  assign lane_admit[0] = admit_count_reg < ADMIT_LIMIT;
  assign lane_admit[1] = admit_count_reg < ADMIT_LIMIT - 5'd1;
  assign lane_admit[2] = admit_count_reg < ADMIT_LIMIT - 5'd2;
  assign lane_kept = lane_valid & lane_admit;
  assign lane_refused = lane_valid & ~lane_admit;

  // The refused queue places its lanes from the valids before reset gating,
  // which keeps the reset input off its write enables. Its pointers and
  // count are reset, so an arrival in reset leaves no entry.
  wire [2:0] place_valid;
  wire [2:0] place_kept;
  wire [2:0] place_refused;

  assign place_valid[0] = s_str_valid | s_l1a_valid | s_r3_valid;
  assign place_valid[1] = (s_str_valid & s_l1a_valid) | (s_str_valid & s_r3_valid) |
      (s_l1a_valid & s_r3_valid);
  assign place_valid[2] = s_str_valid & s_l1a_valid & s_r3_valid;
  assign place_kept = place_valid & lane_admit;
  assign place_refused = place_valid & ~lane_admit;

  assign o_admit[ADMIT_STR] = lane_admit[0];
  assign o_admit[ADMIT_L1A] = s_str_valid ? lane_admit[1] : lane_admit[0];
  assign o_admit[ADMIT_R3] = (s_str_valid & s_l1a_valid) ? lane_admit[2] :
      (s_str_valid | s_l1a_valid) ? lane_admit[1] : lane_admit[0];

  assign admit_arrive_count = {1'b0, lane_kept[0]} + {1'b0, lane_kept[1]} + {1'b0, lane_kept[2]};
  assign arrive_count = admit_arrive_count;
  assign refuse_event = |lane_refused;

  always @(posedge clk) begin
    if (!rst_n) begin
      admit_count_reg <= {ADMIT_COUNT_W{1'b0}};
      refused_reg     <= 1'b0;
    end else begin
      admit_count_reg <= admit_count_reg + {{(ADMIT_COUNT_W - 2) {1'b0}}, admit_arrive_count} -
          {{(ADMIT_COUNT_W - 1) {1'b0}}, rec_done};
      if (refuse_event) begin
        refused_reg <= 1'b1;
      end else if (i_clear) begin
        refused_reg <= 1'b0;
      end
    end
  end

  assign lane_frame = {2'b00, str_arrive};
  assign lane_r3 = {1'b1, ~(str_arrive & l1a_arrive), ~str_arrive & ~l1a_arrive};
  assign lane_pair = {1'b0, str_arrive & l1a_arrive & r3_arrive,
                      ~str_arrive & l1a_arrive & r3_arrive};

  // Crossing ends. The phase input lags a cycle, so a zero marks a crossing
  // that started in the previous cycle. An L1A or regional request arrives
  // three cycles after its crossing started, so it is overdue on arrival
  // when either of the two cycles before showed a new crossing. A stream
  // request arrives with its own crossing's start and is never overdue then.
  assign crossing_start = (i_phase == {`CTC_PHASE_W{1'b0}});
  assign lane_overdue = ~lane_frame & {3{crossing_start | crossing_start_reg}};

  // Entries held at their phase stay due, so a request held back by older
  // ones that went late is decided as soon as they are
  assign l1a_phase = (i_phase == `CTC_L1A_PHASE);
  assign frame_phase = (i_phase == `CTC_FRAME_PHASE);
  assign phase_due = (pend_frame_reg & {PEND_DEPTH{frame_phase}}) |
      (~pend_frame_reg & {PEND_DEPTH{l1a_phase}});

  assign lane0_place = lane_kept[0] ? pend_wr_place : {PEND_DEPTH{1'b0}};
  assign lane1_place = lane_kept[1] ? wr_place_1 : {PEND_DEPTH{1'b0}};
  assign lane2_place = lane_kept[2] ? wr_place_2 : {PEND_DEPTH{1'b0}};
  assign arrive_place = lane0_place | lane1_place | lane2_place;
  assign r3_place = (lane_r3[0] ? lane0_place : {PEND_DEPTH{1'b0}}) |
      (lane_r3[1] ? lane1_place : {PEND_DEPTH{1'b0}}) |
      (lane_r3[2] ? lane2_place : {PEND_DEPTH{1'b0}});
  assign pair_place = (lane_pair[0] ? lane0_place : {PEND_DEPTH{1'b0}}) |
      (lane_pair[1] ? lane1_place : {PEND_DEPTH{1'b0}}) |
      (lane_pair[2] ? lane2_place : {PEND_DEPTH{1'b0}});
  assign overdue_place = (lane_overdue[0] ? lane0_place : {PEND_DEPTH{1'b0}}) |
      (lane_overdue[1] ? lane1_place : {PEND_DEPTH{1'b0}}) |
      (lane_overdue[2] ? lane2_place : {PEND_DEPTH{1'b0}});

  assign decide_place = (decide & ~next_refused) ? pend_dec_place : {PEND_DEPTH{1'b0}};
  assign r3_decide_place = (r3_decide & ~r3_from_ref) ? r3_dec_place : {PEND_DEPTH{1'b0}};

  // Numbers are data, written from the valids before reset gating, so the
  // reset input stays off the enables of the number entries. A refused lane
  // writes a place past the queue's end, which no entry uses.
  wire [PEND_DEPTH-1:0] id0_place;
  wire [PEND_DEPTH-1:0] id1_place;
  wire [PEND_DEPTH-1:0] id2_place;
  wire [    L1ID_W-1:0] id0;
  wire [    L1ID_W-1:0] id1;

  assign id0_place = (s_str_valid | s_l1a_valid | s_r3_valid) ? pend_wr_place : {PEND_DEPTH{1'b0}};
  assign id1_place = ((s_str_valid & s_l1a_valid) | (s_str_valid & s_r3_valid) |
                      (s_l1a_valid & s_r3_valid)) ? wr_place_1 : {PEND_DEPTH{1'b0}};
  assign id2_place = (s_str_valid & s_l1a_valid & s_r3_valid) ? wr_place_2 : {PEND_DEPTH{1'b0}};
  assign id0 = s_str_valid ? s_str_num : (s_l1a_valid ? s_l1a_l1id : s_r3_num);
  assign id1 = (s_str_valid & s_l1a_valid) ? s_l1a_l1id : s_r3_num;

  integer entry;

  always @(posedge clk) begin
    for (entry = 0; entry < PEND_DEPTH; entry = entry + 1) begin
      if (id0_place[entry]) pend_id_mem[entry] <= id0;
      if (id1_place[entry]) pend_id_mem[entry] <= id1;
      if (id2_place[entry]) pend_id_mem[entry] <= s_r3_num;
      if (lane0_place[entry]) pend_frame_reg[entry] <= lane_frame[0];
      if (lane1_place[entry]) pend_frame_reg[entry] <= lane_frame[1];
      if (lane2_place[entry]) pend_frame_reg[entry] <= lane_frame[2];
      if (r3_place[entry]) begin
        pend_mask_mem[entry]  <= s_r3_mask;
        pend_floss_reg[entry] <= s_r3_floss;
      end
      if (decide_place[entry]) begin
        pend_drop_reg[entry] <= ~take_slot;
        pend_lost_reg[entry] <= lost_flag;
        pend_slot_mem[entry] <= alloc_slot;
      end
      if (r3_decide_place[entry]) begin
        pend_drop_reg[entry]  <= ~r3_take;
        pend_lost_reg[entry]  <= r3_lost_flag;
        pend_floss_reg[entry] <= r3_floss_flag;
        pend_slot_mem[entry]  <= r3_buf;
      end
    end
  end

  // The kind bits are reset, so a queue that never saw a regional request
  // holds none in any entry
  always @(posedge clk) begin
    if (!rst_n) begin
      pend_r3_reg   <= {PEND_DEPTH{1'b0}};
      pend_pair_reg <= {PEND_DEPTH{1'b0}};
    end else begin
      pend_r3_reg   <= (pend_r3_reg & ~arrive_place) | r3_place;
      pend_pair_reg <= (pend_pair_reg & ~arrive_place) | pair_place;
    end
  end

  // Entries already held become due at every crossing start
  always @(posedge clk) begin
    if (!rst_n) begin
      pend_due_reg       <= {PEND_DEPTH{1'b0}};
      crossing_start_reg <= 1'b0;
    end else begin
      pend_due_reg <= ((pend_due_reg | {PEND_DEPTH{crossing_start}} | phase_due) & ~arrive_place) |
          overdue_place;
      crossing_start_reg <= crossing_start;
    end
  end

  // Entry at the decision pointer. Its kind, pair and due bits, and the
  // floss bits of it and the entry after it, are held in registers so that
  // the decisions read no 32-entry mux. Each cycle they load the entries
  // that the queue holds at the next decision pointer in the next cycle, as
  // the refused queue's head does. A place at or past the write pointer can
  // only take an admitted lane of this cycle, found from the undecided count
  // alone. A floss bit is kept for regional requests only, and a place that
  // takes no arrival is empty, so neither value matters otherwise.
  localparam PEEK = 4;

  wire [PEEK-2:0] peek_frame;
  wire [PEEK-2:0] peek_r3;
  wire [PEEK-2:0] peek_pair;
  wire [PEEK-2:0] peek_due;
  wire [PEEK-1:0] peek_floss;
  wire [     1:0] second_pick;
  wire [PEND_ADDR_W-1:0] peek_ptr[1:PEEK-1];

  genvar peek;
  generate
    for (peek = 0; peek < PEEK; peek = peek + 1) begin : g_peek
      localparam [PEND_ADDR_W-1:0] STEP = peek;
      localparam [PEND_COUNT_W-1:0] REACH = peek;

      wire [PEND_COUNT_W-1:0] lane_index;
      wire                    arriving;
      wire                    from_lane0;
      wire                    from_lane1;
      wire                    lane_r3_bit;
      wire                    held_floss;

      assign lane_index = REACH - pend_wait_count_reg;
      assign arriving = pend_wait_count_reg <= REACH;
      assign from_lane0 = lane_index == {PEND_COUNT_W{1'b0}};
      assign from_lane1 = lane_index == {{(PEND_COUNT_W - 1) {1'b0}}, 1'b1};
      assign lane_r3_bit = from_lane0 ? lane_r3[0] : (from_lane1 ? lane_r3[1] : lane_r3[2]);

      // The registers stand in for the entry at the decision pointer
      if (peek == 0) begin : g_held_floss
        assign held_floss = dec_floss_reg;
      end else begin : g_stored_floss
        assign peek_ptr[peek] = pend_dec_ptr_reg + STEP;
        assign held_floss = pend_floss_reg[peek_ptr[peek]];
      end
      assign peek_floss[peek] = (arriving & lane_r3_bit) ? s_r3_floss : held_floss;

      if (peek < PEEK - 1) begin : g_whole
        wire held_frame;
        wire held_r3;
        wire held_pair;
        wire held_due;

        if (peek == 0) begin : g_held
          assign held_frame = dec_frame_reg;
          assign held_r3    = dec_r3_reg;
          assign held_pair  = dec_pair_reg;
          assign held_due   = dec_due_reg;
        end else begin : g_stored
          assign held_frame = pend_frame_reg[peek_ptr[peek]];
          assign held_r3    = pend_r3_reg[peek_ptr[peek]];
          assign held_pair  = pend_pair_reg[peek_ptr[peek]];
          assign held_due   = pend_due_reg[peek_ptr[peek]];
        end

        assign peek_frame[peek] = ~arriving ? held_frame :
            from_lane0 ? lane_frame[0] : from_lane1 ? lane_frame[1] : lane_frame[2];
        assign peek_r3[peek] = ~arriving ? held_r3 : lane_r3_bit;
        assign peek_pair[peek] = ~arriving ? held_pair :
            from_lane0 ? lane_pair[0] : from_lane1 ? lane_pair[1] : lane_pair[2];
        assign peek_due[peek] = ~arriving ?
            (held_due | crossing_start | (held_frame ? frame_phase : l1a_phase)) :
            from_lane0 ? lane_overdue[0] : from_lane1 ? lane_overdue[1] : lane_overdue[2];
      end
    end
  endgenerate

  assign second_pick = decide_count + 2'd1;

  // At most two are decided in a cycle, so a count of 3 takes entry 2
  // rather than reading past the end of the peek entries
  always @(posedge clk) begin
    if (!rst_n) begin
      dec_frame_reg        <= 1'b0;
      dec_r3_reg           <= 1'b0;
      dec_pair_reg         <= 1'b0;
      dec_due_reg          <= 1'b0;
      dec_floss_reg        <= 1'b0;
      dec_second_floss_reg <= 1'b0;
    end else begin
      dec_frame_reg        <= decide_count[1] ? peek_frame[2] : peek_frame[{1'b0, decide_count[0]}];
      dec_r3_reg           <= decide_count[1] ? peek_r3[2] : peek_r3[{1'b0, decide_count[0]}];
      dec_pair_reg         <= decide_count[1] ? peek_pair[2] : peek_pair[{1'b0, decide_count[0]}];
      dec_due_reg          <= decide_count[1] ? peek_due[2] : peek_due[{1'b0, decide_count[0]}];
      dec_floss_reg        <= peek_floss[decide_count];
      dec_second_floss_reg <= peek_floss[second_pick];
    end
  end

  // The decision pointer and the count of undecided requests step from
  // values worked out ahead of the decisions
  wire [ PEND_ADDR_W-1:0] dec_ptr_one;
  wire [ PEND_ADDR_W-1:0] dec_ptr_two;
  wire [PEND_COUNT_W-1:0] wait_arrived;
  wire [PEND_COUNT_W-1:0] wait_less_one;
  wire [PEND_COUNT_W-1:0] wait_less_two;

  assign dec_ptr_one   = pend_dec_ptr_reg + 1'b1;
  assign dec_ptr_two   = pend_dec_ptr_reg + {{(PEND_ADDR_W - 2) {1'b0}}, 2'd2};
  assign wait_arrived  = pend_wait_count_reg + {{(PEND_COUNT_W - 2) {1'b0}}, arrive_count};
  assign wait_less_one = wait_arrived - 1'b1;
  assign wait_less_two = wait_arrived - {{(PEND_COUNT_W - 2) {1'b0}}, 2'd2};

  always @(posedge clk) begin
    if (!rst_n) begin
      pend_wr_ptr_reg     <= {PEND_ADDR_W{1'b0}};
      pend_dec_ptr_reg    <= {PEND_ADDR_W{1'b0}};
      pend_rd_ptr_reg     <= {PEND_ADDR_W{1'b0}};
      pend_count_reg      <= {PEND_COUNT_W{1'b0}};
      pend_wait_count_reg <= {PEND_COUNT_W{1'b0}};
    end else begin
      pend_wr_ptr_reg <= pend_wr_ptr_reg + {{(PEND_ADDR_W - 2) {1'b0}}, arrive_count};
      pend_dec_ptr_reg <= decide_count[1] ? dec_ptr_two :
          (decide_count[0] ? dec_ptr_one : pend_dec_ptr_reg);
      if (rec_done) pend_rd_ptr_reg <= pend_rd_ptr_reg + 1'b1;
      pend_count_reg <= pend_count_reg + {{(PEND_COUNT_W - 2) {1'b0}}, arrive_count} -
          {{(PEND_COUNT_W - 1) {1'b0}}, rec_done};
      pend_wait_count_reg <= decide_count[1] ? wait_less_two :
          (decide_count[0] ? wait_less_one : wait_arrived);
    end
  end

  // ---------------------------------------------------------------------------
  // Refused requests and refused runs
  // ---------------------------------------------------------------------------
  wire                       run_ready;
  wire [         L1ID_W-1:0] run_l1id;
  wire [`CTC_REFUSED_CNT_W-1:0] run_more;
  wire [`CTC_REFUSED_CNT_W-1:0] run_named_more;
  wire                       run_l1id_na;
  wire                       refused_run_lost;

  ctc_derand_refused u_refused (
      .clk            (clk),
      .rst_n          (rst_n),
      .i_phase        (i_phase),
      .s_lane_refused (place_refused),
      .s_lane_admitted(place_kept),
      .s_lane_frame   (lane_frame),
      .s_lane_r3      (lane_r3),
      .s_lane_pair    (lane_pair),
      .s_lane_overdue (lane_overdue),
      .s_lane_id      ({s_r3_num, id1, id0}),
      .s_r3_floss     (s_r3_floss),
      .s_tag_base     (pend_wr_ptr_reg),
      .i_lane_open    (lane_admit),
      .o_head_valid   (ref_valid),
      .o_head_tag     (ref_tag),
      .o_head_frame   (ref_frame),
      .o_head_r3      (ref_r3),
      .o_head_pair    (ref_pair),
      .o_head_due     (ref_due),
      .o_head_floss   (ref_floss),
      .o_head_id      (ref_id),
      .o_second_floss (ref_second_floss),
      .i_decided      (ref_decided),
      .s_run_valid    (decide & next_refused & ~next_frame),
      .s_run_tag      (ref_tag),
      .s_run_l1id     (ref_id),
      .i_pend_rd      (pend_rd_ptr_reg),
      .o_run_ready    (run_ready),
      .o_run_l1id     (run_l1id),
      .o_run_more      (run_more),
      .o_run_named_more(run_named_more),
      .o_run_l1id_na  (run_l1id_na),
      .i_clear        (i_clear),
      .o_run_lost     (refused_run_lost)
  );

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
      .s_req_valid     (undecided & ~next_r3),
      .s_req_frame     (next_frame),
      .s_req_due       (next_due),
      .s_req_refused   (next_refused),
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
  // Records of a busy L1A or a lost frame are dropped. A refused run ahead of
  // the oldest admitted request leaves first, in a cycle of its own, and
  // enters the descriptor queue whole.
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

  assign s_rec_ready = rst_n & pend_valid & ~run_ready;
  assign rec_take = s_rec_valid & s_rec_ready;
  assign rec_done = rec_take & s_rec_last;
  assign run_done = run_ready;

  assign rec_nodata = s_rec_flags[`CTC_REC_FLAG_NODATA];
  assign rec_dbe = s_rec_flags[`CTC_REC_FLAG_DBE];
  assign rec_sbe = s_rec_flags[`CTC_REC_FLAG_SBE];
  assign rec_empty = s_rec[R_COUNT_LSB+:`CTC_COUNT_W] == {`CTC_COUNT_W{1'b0}};

  // Zero suppression is decided here, so suppressed records are never stored
  assign rec_keep = ~rec_empty | rec_nodata | rec_dbe | (s_rec[R_OVF] & ~rec_dbe);
  assign rec_xonly = rec_empty | rec_dbe;
  assign rec_pos_onehot = (rec_pos_reg < POS_LIMIT) ?
      ({{(WIN_MAX - 1) {1'b0}}, 1'b1} << rec_pos_reg) : {WIN_MAX{1'b0}};
  assign rec_write = rec_take & ~head_drop &
      (head_r3 | (rec_keep & (rec_pos_reg < POS_LIMIT)));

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
  wire [STORE_ADDR_W-1:0] slot_write_addr;
  wire [STORE_ADDR_W-1:0] slot_read_addr;
  wire [STORE_ADDR_W-1:0] write_addr;
  wire [STORE_ADDR_W-1:0] read_addr;
  wire [     STORE_W-1:0] store_rdata;

  assign drd_read = s_drd_valid & rst_n;

  generate
    if (STORE_ADDR_W > SLOT_ADDR_W) begin : g_addr_pad
      assign slot_write_addr = {{(STORE_ADDR_W - SLOT_ADDR_W) {1'b0}}, head_slot, rec_pos_reg};
      assign slot_read_addr  = {{(STORE_ADDR_W - SLOT_ADDR_W) {1'b0}}, s_drd_slot, s_drd_pos};
    end else begin : g_addr_slots
      assign slot_write_addr = {head_slot, rec_pos_reg};
      assign slot_read_addr  = {s_drd_slot, s_drd_pos};
    end
  endgenerate

  // Buffer rows follow the slots
  assign write_addr = head_r3 ?
      BUFFER_BASE + {{(STORE_ADDR_W - SLOT_W) {1'b0}}, head_slot} : slot_write_addr;
  assign read_addr = s_drd_buf ?
      BUFFER_BASE + {{(STORE_ADDR_W - SLOT_W) {1'b0}}, s_drd_slot} : slot_read_addr;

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
  wire queue_run_lost;
  wire run_lost;

  // A refused run's L1As are busy events without a BCID
  localparam [`CTC_REFUSED_CNT_W-1:0] NO_MORE = {`CTC_REFUSED_CNT_W{1'b0}};

  assign enq_valid = (rec_done & ~head_r3 & ~(head_frame & head_drop)) | run_done;

  ctc_derand_queue u_queue (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_enq_valid     (enq_valid),
      .s_enq_busy      (head_drop | run_done),
      .s_enq_frame     (head_frame & ~run_done),
      .s_enq_lost      (head_lost),
      .s_enq_slot      (head_slot),
      .s_enq_l1id      (run_done ? run_l1id : head_id),
      .s_enq_bcid      (s_rec_bcid),
      .s_enq_bcid_na   (run_done | (s_rec_bcid_na & ~head_frame)),
      .s_enq_flags     ({fin_nodata, fin_dbe, fin_sbe, fin_trunc, fin_ovf} & {5{~run_done}}),
      .s_enq_keep      (fin_keep),
      .s_enq_xing_only (fin_xonly),
      .s_enq_len       (fin_len),
      .s_enq_more      (run_done ? run_more : NO_MORE),
      .s_enq_named_more(run_done ? run_named_more : NO_MORE),
      .s_enq_l1id_na   (run_done & run_l1id_na),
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
      .o_run_lost      (queue_run_lost)
  );

  assign run_lost = queue_run_lost | refused_run_lost;

  // ---------------------------------------------------------------------------
  // Request buffers
  // ---------------------------------------------------------------------------
  // A buffer given back by the packer counts as free from the cycle after
  // the return, as a slot does.
  reg  [  BUFFERS-1:0] buf_held_mask_reg;
  reg  [BUF_COUNT_W-1:0] buf_held_count_reg;
  reg                  r3_lost_pending_reg;
  reg                  r3_floss_pending_reg;

  wire                 buf_room;
  wire                 r3_lost_event;
  wire [  BUFFERS-1:0] buf_alloc_onehot;
  wire [  BUFFERS-1:0] buf_alloc;
  wire [  BUFFERS-1:0] buf_release;

  assign buf_room = (buf_held_count_reg < i_r3_buffers) & (buf_held_count_reg != ALL_BUFFERS);
  assign r3_take = r3_decide & buf_room & ~r3_refused;
  assign r3_lost_event = r3_decide & ~r3_take;
  assign buf_alloc_onehot = ~buf_held_mask_reg & (buf_held_mask_reg + ONE_BUFFER);
  assign buf_alloc = r3_take ? buf_alloc_onehot : {BUFFERS{1'b0}};
  assign buf_release = s_pfree_valid ? (ONE_BUFFER << s_pfree_buf) : {BUFFERS{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      buf_held_mask_reg  <= {BUFFERS{1'b0}};
      buf_held_count_reg <= {BUF_COUNT_W{1'b0}};
    end else begin
      buf_held_mask_reg <= (buf_held_mask_reg & ~buf_release) | buf_alloc;
      buf_held_count_reg <= buf_held_count_reg + {{(BUF_COUNT_W - 1) {1'b0}}, r3_take} -
          {{(BUF_COUNT_W - 1) {1'b0}}, s_pfree_valid};
    end
  end

  assign r3_buf        = encode_buffer(buf_alloc_onehot);
  assign r3_lost_flag  = r3_lost_pending_reg;
  assign r3_floss_flag = r3_floss_pending_reg | r3_floss;

  // ---------------------------------------------------------------------------
  // Lost regional requests
  // ---------------------------------------------------------------------------
  // A clear in the cycle of a lost request empties the count and then counts
  // it. The loss is added one cycle late, off the decision's path, and the
  // read adds a loss still on its way, so every read sees the count of the
  // decision cycle.
  reg  [REG_DW-1:0] r3_lost_count_reg;
  reg               r3_lost_event_reg;
  reg               r3_lost_reg;

  wire [  REG_DW:0] r3_lost_sum;
  wire [REG_DW-1:0] r3_lost_count;

  assign r3_lost_sum   = {1'b0, r3_lost_count_reg} + {{REG_DW{1'b0}}, r3_lost_event_reg};
  assign r3_lost_count = r3_lost_sum[REG_DW] ? {REG_DW{1'b1}} : r3_lost_sum[REG_DW-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      r3_lost_count_reg    <= {REG_DW{1'b0}};
      r3_lost_event_reg    <= 1'b0;
      r3_lost_reg          <= 1'b0;
      r3_lost_pending_reg  <= 1'b0;
      r3_floss_pending_reg <= 1'b0;
    end else begin
      r3_lost_event_reg <= r3_lost_event;
      r3_lost_count_reg <= i_clear ? {REG_DW{1'b0}} : r3_lost_count;
      if (r3_lost_event) begin
        r3_lost_reg <= 1'b1;
      end else if (i_clear) begin
        r3_lost_reg <= 1'b0;
      end
      if (r3_lost_event) begin
        r3_lost_pending_reg  <= 1'b1;
        r3_floss_pending_reg <= r3_floss_flag;
      end else if (r3_take) begin
        r3_lost_pending_reg  <= 1'b0;
        r3_floss_pending_reg <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Region count
  // ---------------------------------------------------------------------------
  // Four stages from the record take to the enqueue cycle: region filter,
  // board counts, sums over four boards and the total. A double-error record
  // is delivered empty, so its count is 0 whatever its map holds.
  reg  [                 3:0] pkt_stage_valid_reg;
  reg  [   PKT_FIELD_W-1:0]   pkt_stage_field_reg [0:3];
  reg  [          N_CH-1:0]   region_map_reg;
  reg  [N_BOARDS*BOARD_COUNT_W-1:0] board_count_reg;
  reg  [GROUPS*GROUP_COUNT_W-1:0]   group_count_reg;
  reg  [       COUNT_W-1:0]   region_count_reg;

  wire                        pkt_rec_valid;
  wire [          N_CH-1:0]   region_bits;
  wire [         PKF_W-1:0]   pkt_rec_flags;
  wire [        BCID_W-1:0]   pkt_rec_bcid;
  wire [   PKT_FIELD_W-1:0]   pkt_rec_field;
  wire [N_BOARDS*BOARD_COUNT_W-1:0] board_count;
  reg  [GROUPS*GROUP_COUNT_W-1:0]   group_count;
  reg  [       COUNT_W-1:0]   region_count;

  assign pkt_rec_valid = rec_done & head_r3 & ~head_drop;

  genvar board;
  generate
    for (board = 0; board < N_BOARDS; board = board + 1) begin : g_region
      assign region_bits[16*board+:16] = {16{head_mask[board%4] & ~rec_dbe}};
      assign board_count[BOARD_COUNT_W*board+:BOARD_COUNT_W] =
          count_board(region_map_reg[16*board+:16]);
    end
  endgenerate

  integer group;
  integer member;

  always @(*) begin
    group_count = {(GROUPS * GROUP_COUNT_W) {1'b0}};
    for (group = 0; group < GROUPS; group = group + 1) begin
      for (member = 0; member < 4; member = member + 1) begin
        if (4 * group + member < N_BOARDS) begin
          group_count[GROUP_COUNT_W*group+:GROUP_COUNT_W] =
              group_count[GROUP_COUNT_W*group+:GROUP_COUNT_W] +
              {{(GROUP_COUNT_W - BOARD_COUNT_W) {1'b0}},
               board_count_reg[BOARD_COUNT_W*(4*group+member)+:BOARD_COUNT_W]};
        end
      end
    end
  end

  always @(*) begin
    region_count = {COUNT_W{1'b0}};
    for (group = 0; group < GROUPS; group = group + 1) begin
      region_count = region_count + {{(COUNT_W - GROUP_COUNT_W) {1'b0}},
                                     group_count_reg[GROUP_COUNT_W*group+:GROUP_COUNT_W]};
    end
  end

  // Packet flags of record T; TRUNC and OVERFLOW of an empty DBE record are 0
  assign pkt_rec_flags = {
    head_lost,
    head_floss,
    rec_nodata,
    rec_dbe,
    rec_sbe,
    s_rec[R_TRUNC] & ~rec_dbe,
    s_rec[R_OVF] & ~rec_dbe
  };
  assign pkt_rec_bcid = (rec_nodata | rec_dbe) ? {BCID_W{1'b0}} : s_rec_bcid;
  assign pkt_rec_field = {pkt_rec_flags, pkt_rec_bcid, head_mask, head_id, head_slot};

  always @(posedge clk) begin
    if (!rst_n) begin
      pkt_stage_valid_reg <= 4'b0000;
    end else begin
      pkt_stage_valid_reg <= {pkt_stage_valid_reg[2:0], pkt_rec_valid};
    end
  end

  always @(posedge clk) begin
    pkt_stage_field_reg[0] <= pkt_rec_field;
    pkt_stage_field_reg[1] <= pkt_stage_field_reg[0];
    pkt_stage_field_reg[2] <= pkt_stage_field_reg[1];
    pkt_stage_field_reg[3] <= pkt_stage_field_reg[2];
    region_map_reg         <= s_rec[`CTC_REC_MAP_LSB+:N_CH] & region_bits;
    board_count_reg        <= board_count;
    group_count_reg        <= group_count;
    region_count_reg       <= region_count;
  end

  // ---------------------------------------------------------------------------
  // Packet queue
  // ---------------------------------------------------------------------------
  // Every entry holds a buffer, so the queue and its output register never
  // hold more than 16 descriptors between them. The output register loads
  // in the cycle after the push, as in the descriptor queue, so a packet is
  // offered two cycles after its enqueue cycle.
  reg  [      PKT_W-1:0] pkt_mem              [0:PKT_DEPTH-1];
  reg  [ PKT_ADDR_W-1:0] pkt_wr_ptr_reg;
  reg  [ PKT_ADDR_W-1:0] pkt_rd_ptr_reg;
  reg  [PKT_COUNT_W-1:0] pkt_count_reg;
  reg                    pkt_out_valid_reg;
  reg  [      PKT_W-1:0] pkt_out_reg;

  wire                   pkt_push;
  wire                   pkt_pop;
  wire                   pkt_load;

  assign pkt_push = pkt_stage_valid_reg[3];
  assign pkt_pop  = pkt_out_valid_reg & m_pkt_ready;
  assign pkt_load = (~pkt_out_valid_reg | pkt_pop) & (pkt_count_reg != {PKT_COUNT_W{1'b0}});

  always @(posedge clk) begin
    if (pkt_push) pkt_mem[pkt_wr_ptr_reg] <= {region_count_reg, pkt_stage_field_reg[3]};
    if (pkt_load) pkt_out_reg <= pkt_mem[pkt_rd_ptr_reg];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pkt_wr_ptr_reg    <= {PKT_ADDR_W{1'b0}};
      pkt_rd_ptr_reg    <= {PKT_ADDR_W{1'b0}};
      pkt_count_reg     <= {PKT_COUNT_W{1'b0}};
      pkt_out_valid_reg <= 1'b0;
    end else begin
      if (pkt_push) pkt_wr_ptr_reg <= pkt_wr_ptr_reg + 1'b1;
      if (pkt_load) pkt_rd_ptr_reg <= pkt_rd_ptr_reg + 1'b1;
      pkt_count_reg <= pkt_count_reg + {{(PKT_COUNT_W - 1) {1'b0}}, pkt_push} -
          {{(PKT_COUNT_W - 1) {1'b0}}, pkt_load};
      if (pkt_load) begin
        pkt_out_valid_reg <= 1'b1;
      end else if (pkt_pop) begin
        pkt_out_valid_reg <= 1'b0;
      end
    end
  end

  assign m_pkt_valid = pkt_out_valid_reg & rst_n;
  assign m_pkt_buf   = pkt_out_reg[P_BUF_LSB+:BUF_W];
  assign m_pkt_num   = pkt_out_reg[P_NUM_LSB+:NUM_W];
  assign m_pkt_mask  = pkt_out_reg[P_MASK_LSB+:MASK_W];
  assign m_pkt_bcid  = pkt_out_reg[P_BCID_LSB+:BCID_W];
  assign m_pkt_flags = pkt_out_reg[P_FLAGS_LSB+:PKF_W];
  assign m_pkt_count = pkt_out_reg[PKT_FIELD_W+:COUNT_W];

  // ---------------------------------------------------------------------------
  // Busy event count
  // ---------------------------------------------------------------------------
  // The events are added one cycle late, off the decision's path, and the
  // read adds those still on their way, as for the lost regional requests.
  // A clear empties the count and then counts the events of its own cycle.
  reg  [REG_DW-1:0] busy_events_reg;
  reg  [       1:0] busy_events_add_reg;

  wire [       1:0] busy_events_add;
  wire [  REG_DW:0] busy_events_sum;
  wire [REG_DW-1:0] busy_events;

  assign busy_events_add = {1'b0, decide_busy} + {1'b0, demote};
  assign busy_events_sum = {1'b0, busy_events_reg} +
      {{(REG_DW - 1) {1'b0}}, busy_events_add_reg};
  assign busy_events = busy_events_sum[REG_DW] ? {REG_DW{1'b1}} : busy_events_sum[REG_DW-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_events_reg     <= {REG_DW{1'b0}};
      busy_events_add_reg <= 2'd0;
    end else begin
      busy_events_add_reg <= busy_events_add;
      busy_events_reg     <= i_clear ? {REG_DW{1'b0}} : busy_events;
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
  wire              read_lost_r3;
  reg  [REG_DW-1:0] status_word;

  assign read_status = i_reg_rd & (i_reg_addr == `CTC_A_READOUT_STATUS);
  assign read_busy_events = i_reg_rd & (i_reg_addr == `CTC_A_BUSY_EVENT_CNT);
  assign read_lost_frames = i_reg_rd & (i_reg_addr == `CTC_A_STREAM_LOST_CNT);
  assign read_lost_r3 = i_reg_rd & (i_reg_addr == `CTC_A_R3_LOST_CNT);

  always @(*) begin
    status_word                     = {REG_DW{1'b0}};
    status_word[S_RUN_LOST]         = run_lost;
    status_word[S_BUSY]             = busy;
    status_word[S_STREAM_LOST]      = stream_lost;
    status_word[S_R3_LOST]          = r3_lost_reg;
    status_word[S_REFUSED]          = refused_reg;
    status_word[S_FREE_LSB+:FREE_W] = free_count;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      reg_ack_reg   <= 1'b0;
      reg_rdata_reg <= {REG_DW{1'b0}};
    end else begin
      reg_ack_reg <= read_status | read_busy_events | read_lost_frames | read_lost_r3;
      if (read_status) begin
        reg_rdata_reg <= status_word;
      end else if (read_busy_events) begin
        reg_rdata_reg <= busy_events;
      end else if (read_lost_frames) begin
        reg_rdata_reg <= lost_count;
      end else if (read_lost_r3) begin
        reg_rdata_reg <= r3_lost_count;
      end else begin
        reg_rdata_reg <= {REG_DW{1'b0}};
      end
    end
  end

  assign o_reg_ack   = reg_ack_reg;
  assign o_reg_rdata = reg_rdata_reg;

endmodule

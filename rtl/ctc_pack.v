// =============================================================================
// ctc_pack.v : readout packer for events, frames and packets
// =============================================================================
`include "ctc_defs.vh"

module ctc_pack #(
    parameter N_BOARDS = 16
) (
    input wire clk,
    input wire rst_n,

    // Descriptors from the derandomizer
    input  wire                      s_desc_valid,
    output wire                      s_desc_ready,
    input  wire [   `CTC_L1ID_W-1:0] s_desc_l1id,
    input  wire [   `CTC_BCID_W-1:0] s_desc_bcid,
    input  wire [    `CTC_EVF_W-1:0] s_desc_flags,
    input  wire [               2:0] s_desc_len,
    input  wire [`CTC_SLOT_ID_W-1:0] s_desc_slot,
    input  wire [  `CTC_WIN_MAX-1:0] s_desc_keep,
    input  wire [  `CTC_WIN_MAX-1:0] s_desc_xing_only,
    input  wire [`CTC_RUN_CNT_W-1:0] s_desc_count,
    input  wire                      s_desc_frame,

    // Packet descriptors from the derandomizer
    input  wire                      s_pkt_valid,
    output wire                      s_pkt_ready,
    input  wire [ `CTC_R3_NUM_W-1:0] s_pkt_num,
    input  wire [`CTC_R3_MASK_W-1:0] s_pkt_mask,
    input  wire [   `CTC_BCID_W-1:0] s_pkt_bcid,
    input  wire [    `CTC_PKF_W-1:0] s_pkt_flags,
    input  wire [  `CTC_COUNT_W-1:0] s_pkt_count,
    input  wire [ `CTC_R3_BUF_W-1:0] s_pkt_buf,

    // Slot reads
    output wire                               m_drd_valid,
    output wire [         `CTC_SLOT_ID_W-1:0] m_drd_slot,
    output wire [                        2:0] m_drd_pos,
    output wire                               m_drd_buf,
    input  wire                               s_drd_valid,
    input  wire [`CTC_REC_W(16*N_BOARDS)-1:0] s_drd_rec,
    // The SBE flag of a record is unused here, because the header carries it
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [        `CTC_REC_FLAG_W-1:0] s_drd_flags,
    /* verilator lint_on UNUSEDSIGNAL */

    // Slot release
    output wire                      m_free_valid,
    output wire [`CTC_SLOT_ID_W-1:0] m_free_slot,

    // Buffer release
    output wire                     m_pfree_valid,
    output wire [`CTC_R3_BUF_W-1:0] m_pfree_buf,

    // Header-0 transfers
    output wire m_start_valid,

    // Readout stream
    output wire [`CTC_WORD_W-1:0] m_data,
    output wire                   m_data_valid,
    output wire                   m_data_last,
    input  wire                   m_data_ready
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam N_CH = 16 * N_BOARDS;
  localparam WIN_MAX = `CTC_WIN_MAX;
  localparam SLOT_W = `CTC_SLOT_ID_W;
  localparam L1ID_W = `CTC_L1ID_W;
  localparam BCID_W = `CTC_BCID_W;
  localparam EVF_W = `CTC_EVF_W;
  localparam HDR1_FLAGS_W = `CTC_EVF_HDR1_W;
  localparam COUNT_W = `CTC_RUN_CNT_W;
  localparam WORD_W = `CTC_WORD_W;
  localparam HITS = `CTC_REC_SLOTS;
  localparam HIT_W = 5;
  localparam GROUPS = N_CH / 32;
  localparam GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam CHAN_W = 8;
  localparam WORDS_W = 16;
  localparam MASK_W = `CTC_R3_MASK_W;
  localparam PKF_W = `CTC_PKF_W;
  localparam BUF_W = `CTC_R3_BUF_W;
  localparam NHIT_W = `CTC_COUNT_W;
  localparam BCOUNT_W = 5;
  localparam BASE_W = 6;
  localparam BOARD_W = GROUP_W + 1;
  localparam SUM_LEVELS = (N_BOARDS > 1) ? $clog2(N_BOARDS) : 1;

  // Record fields
  localparam R_SLOT_LSB = `CTC_REC_SLOT_LSB(N_CH);
  localparam R_BCID_LSB = `CTC_REC_BCID_LSB(N_CH);
  localparam R_COUNT_LSB = `CTC_REC_COUNT_LSB(N_CH);
  localparam R_TRUNC = `CTC_REC_TRUNC(N_CH);
  localparam R_OVF = `CTC_REC_OVF(N_CH);

  // Sized constants
  localparam integer LAST_GROUP_INDEX = GROUPS - 1;
  localparam [GROUP_W-1:0] LAST_GROUP = LAST_GROUP_INDEX[GROUP_W-1:0];
  localparam [`CTC_COUNT_W-1:0] HITS_KEPT = HITS;

  // Word sequence
  localparam [2:0] S_HDR0 = 3'd0;
  localparam [2:0] S_HDR1 = 3'd1;
  localparam [2:0] S_XING = 3'd2;
  localparam [2:0] S_HIT = 3'd3;
  localparam [2:0] S_MAP = 3'd4;
  localparam [2:0] S_TRAILER = 3'd5;
  localparam [2:0] S_PKT_HIT = 3'd6;
  localparam [2:0] S_PKT_MAP = 3'd7;

  // Output queue entry: header 0, slot free, buffer free, slot or buffer,
  // last, word
  localparam FIFO_W = 1 + 1 + 1 + SLOT_W + 1 + WORD_W;
  localparam Q_START = FIFO_W - 1;
  localparam Q_FREE = FIFO_W - 2;
  localparam Q_PFREE = FIFO_W - 3;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic [HIT_W-1:0] encode32;
    input [31:0] onehot;
    integer i;
    begin
      encode32 = {HIT_W{1'b0}};
      for (i = 0; i < 32; i = i + 1) begin
        if (onehot[i]) encode32 = encode32 | i[HIT_W-1:0];
      end
    end
  endfunction

  function automatic [GROUP_W-1:0] encode_group;
    input [GROUPS-1:0] onehot;
    integer i;
    begin
      encode_group = {GROUP_W{1'b0}};
      for (i = 0; i < GROUPS; i = i + 1) begin
        if (onehot[i]) encode_group = encode_group | i[GROUP_W-1:0];
      end
    end
  endfunction

  function automatic [2:0] encode_pos;
    input [WIN_MAX-1:0] onehot;
    integer i;
    begin
      encode_pos = 3'd0;
      for (i = 0; i < WIN_MAX; i = i + 1) begin
        if (onehot[i]) encode_pos = encode_pos | i[2:0];
      end
    end
  endfunction

  // Hits of one board, as a tree of adders
  function automatic [4:0] count16;
    input [15:0] bits;
    reg [1:0] pair[0:7];
    reg [2:0] quad[0:3];
    reg [3:0] oct[0:1];
    integer i;
    begin
      for (i = 0; i < 8; i = i + 1) pair[i] = {1'b0, bits[2*i]} + {1'b0, bits[2*i+1]};
      for (i = 0; i < 4; i = i + 1) quad[i] = {1'b0, pair[2*i]} + {1'b0, pair[2*i+1]};
      for (i = 0; i < 2; i = i + 1) oct[i] = {1'b0, quad[2*i]} + {1'b0, quad[2*i+1]};
      count16 = {1'b0, oct[0]} + {1'b0, oct[1]};
    end
  endfunction

  // Sum that stops at 32
  function automatic [5:0] add_capped;
    input [5:0] a;
    input [5:0] b;
    reg [6:0] sum;
    begin
      sum = {1'b0, a} + {1'b0, b};
      add_capped = (sum[6] | sum[5]) ? 6'd32 : sum[5:0];
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Record view
  // ---------------------------------------------------------------------------
  wire [            31:0] map_word      [0:GROUPS-1];
  wire [ `CTC_SLOT_W-1:0] hit_slot      [  0:HITS-1];
  wire [      GROUPS-1:0] group_nonzero;
  wire [`CTC_COUNT_W-1:0] rec_count;
  wire                    rec_dbe;
  wire                    rec_nodata;

  genvar g;
  generate
    for (g = 0; g < GROUPS; g = g + 1) begin : g_group
      assign map_word[g]      = s_drd_rec[32*g+:32];
      assign group_nonzero[g] = |s_drd_rec[32*g+:32];
    end
    for (g = 0; g < HITS; g = g + 1) begin : g_slot
      assign hit_slot[g] = s_drd_rec[R_SLOT_LSB+`CTC_SLOT_W*g+:`CTC_SLOT_W];
    end
  endgenerate

  assign rec_count  = s_drd_rec[R_COUNT_LSB+:`CTC_COUNT_W];
  assign rec_dbe    = s_drd_flags[`CTC_REC_FLAG_DBE];
  assign rec_nodata = s_drd_flags[`CTC_REC_FLAG_NODATA];

  // ---------------------------------------------------------------------------
  // Sequencer state
  // ---------------------------------------------------------------------------
  reg  [        2:0] state_reg;
  reg                cont_reg;
  reg                cont_waiting_reg;
  reg                packet_reg;
  reg  [ L1ID_W-1:0] ev_l1id_reg;
  reg  [ BCID_W-1:0] ev_bcid_reg;
  reg  [  EVF_W-1:0] ev_flags_reg;
  reg                ev_frame_reg;
  reg  [        2:0] ev_len_reg;
  reg  [ SLOT_W-1:0] ev_slot_reg;
  reg  [COUNT_W-1:0] ev_left_reg;
  reg  [WIN_MAX-1:0] ev_keep_reg;
  reg  [WIN_MAX-1:0] ev_xonly_reg;
  reg  [WORDS_W-1:0] ev_words_reg;
  reg  [        2:0] rec_pos_reg;
  reg                rec_xonly_reg;
  reg                rec_here_reg;
  reg                rec_trunc_reg;
  reg  [  HIT_W-1:0] hit_index_reg;
  reg  [  HIT_W-1:0] hit_last_reg;
  reg  [GROUP_W-1:0] map_index_reg;
  reg  [       31:0] enc_word_reg;
  reg  [GROUP_W-1:0] enc_group_reg;
  reg  [ GROUPS-1:0] enc_groups_reg;

  // Packet fields, kept apart so that a packet inside a busy run leaves the
  // run's next L1ID, flags and count in place
  reg  [       11:0] pkt_num_reg;
  reg  [ MASK_W-1:0] pkt_mask_reg;
  reg  [ BCID_W-1:0] pkt_bcid_reg;
  reg  [  PKF_W-1:0] pkt_flags_reg;
  reg  [ NHIT_W-1:0] pkt_count_reg;
  reg  [  BUF_W-1:0] pkt_buf_reg;

  reg  [        1:0] fifo_count_reg;

  wire               space;
  wire               at_start;
  wire               event_waiting;
  wire               packet_first;
  wire               take_packet;
  wire               take_event;
  wire               take_desc;
  wire               advance;
  wire               advance_body;
  wire               walk_body;
  wire               rec_here;
  wire               record_end;
  wire               read_next;
  wire               read_any;
  wire [WIN_MAX-1:0] next_onehot;
  wire [        2:0] next_pos;
  wire [        2:0] after_record;

  assign space = fifo_count_reg != 2'd2;
  assign at_start = rst_n & space & (state_reg == S_HDR0);
  assign rec_here = rec_here_reg | s_drd_valid;

  // ---------------------------------------------------------------------------
  // Unit choice
  // ---------------------------------------------------------------------------
  // A waiting packet goes first unless the unit before was a packet and an
  // event or frame waits. The next event of a held run (cont_reg) waits from
  // the cycle after the trailer of its previous event is first offered, which
  // is the cycle after the first one spent in S_HDR0 with room.
  assign event_waiting = cont_reg ? cont_waiting_reg : s_desc_valid;
  assign packet_first = s_pkt_valid & ~(packet_reg & event_waiting);
  assign take_packet = at_start & packet_first;
  assign take_event = at_start & event_waiting & ~packet_first;
  assign take_desc = take_event & ~cont_reg;

  assign s_pkt_ready = at_start & ~(packet_reg & event_waiting);
  assign s_desc_ready = at_start & ~cont_reg & ~packet_first;

  // Word steps after header 0 need no take, which keeps the descriptor
  // valids off the enables of the record and walk registers
  assign walk_body = space & (
      ((state_reg == S_XING) & rec_here) |
      (state_reg == S_HDR1) | (state_reg == S_HIT) | (state_reg == S_MAP) |
      (state_reg == S_TRAILER) | (state_reg == S_PKT_HIT) | (state_reg == S_PKT_MAP));
  assign advance_body = rst_n & walk_body;
  assign advance = advance_body | take_packet | take_event;

  // Last word of the current record
  assign record_end = ((state_reg == S_XING) & rec_xonly_reg) |
      ((state_reg == S_HIT) & (hit_index_reg == hit_last_reg) & ~rec_trunc_reg) |
      ((state_reg == S_MAP) & (map_index_reg == LAST_GROUP));

  // Each kept record of an event is read in the cycle of the word before its
  // first one. A packet's record is read in its take cycle instead, which
  // gives the region filter two cycles before the first hit word.
  assign next_onehot = ev_keep_reg & (~ev_keep_reg + {{(WIN_MAX - 1) {1'b0}}, 1'b1});
  assign next_pos = encode_pos(next_onehot);
  assign read_next = advance_body & ~packet_reg & ((state_reg == S_HDR1) | record_end) & (|ev_keep_reg);
  assign read_any = read_next | take_packet;
  assign after_record = (|ev_keep_reg) ? S_XING : S_TRAILER;

  assign m_drd_valid = read_any;
  assign m_drd_buf = state_reg == S_HDR0;
  assign m_drd_slot = (state_reg == S_HDR0) ? s_pkt_buf : ev_slot_reg;
  assign m_drd_pos = next_pos;

  // ---------------------------------------------------------------------------
  // Hit channel encoder
  // ---------------------------------------------------------------------------
  // The map is walked one 32-bit group at a time. The next non-empty group is
  // loaded as the current one runs out, so every cycle yields a channel.
  wire [       31:0] enc_lowest;
  wire [       31:0] enc_rest;
  wire [ GROUPS-1:0] first_group;
  wire [ GROUPS-1:0] next_group;
  wire [GROUP_W-1:0] first_index;
  wire [GROUP_W-1:0] next_index;
  wire [ CHAN_W-1:0] hit_channel;

  assign enc_lowest = enc_word_reg & (~enc_word_reg + 32'd1);
  assign enc_rest = enc_word_reg & ~enc_lowest;
  assign first_group = group_nonzero & (~group_nonzero + {{(GROUPS - 1) {1'b0}}, 1'b1});
  assign next_group = enc_groups_reg & (~enc_groups_reg + {{(GROUPS - 1) {1'b0}}, 1'b1});
  assign first_index = encode_group(first_group);
  assign next_index = encode_group(next_group);
  generate
    if (GROUP_W + HIT_W < CHAN_W) begin : g_channel_pad
      assign hit_channel = {
        {(CHAN_W - GROUP_W - HIT_W) {1'b0}}, enc_group_reg, encode32(enc_lowest)
      };
    end else begin : g_channel_full
      assign hit_channel = {enc_group_reg, encode32(enc_lowest)};
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Region filter, first stage
  // ---------------------------------------------------------------------------
  // Loaded from the packet's record in the cycle after its read: the map
  // with the channels outside the region cleared, and the hits of every
  // board. Nothing here sits on the record's path to the words.
  reg  [             N_CH-1:0] region_map_reg;
  reg  [BCOUNT_W*N_BOARDS-1:0] board_count_reg;

  wire [             N_CH-1:0] channel_in_region;
  wire [BCOUNT_W*N_BOARDS-1:0] board_count;

  generate
    for (g = 0; g < N_BOARDS; g = g + 1) begin : g_board_region
      assign channel_in_region[16*g+:16]       = {16{pkt_mask_reg[g%4]}};
      assign board_count[BCOUNT_W*g+:BCOUNT_W] = count16(s_drd_rec[16*g+:16]);
    end
  endgenerate

  always @(posedge clk) begin
    if (s_drd_valid && packet_reg) begin
      region_map_reg  <= s_drd_rec[N_CH-1:0] & channel_in_region;
      board_count_reg <= board_count;
    end
  end

  // ---------------------------------------------------------------------------
  // Region filter, second stage
  // ---------------------------------------------------------------------------
  // The slot of a board's first hit is the number of hits on the boards
  // below it. The sums are a parallel prefix that stops at 32, because no
  // hit from slot 32 on has a slot, and they are loaded with the crossing
  // word.
  wire [BASE_W*N_BOARDS-1:0] prefix_sum [0:SUM_LEVELS];
  wire [BASE_W*N_BOARDS-1:0] board_base;

  genvar level;
  generate
    for (g = 0; g < N_BOARDS; g = g + 1) begin : g_prefix_start
      assign prefix_sum[0][BASE_W*g+:BASE_W] = {
        {(BASE_W - BCOUNT_W) {1'b0}}, board_count_reg[BCOUNT_W*g+:BCOUNT_W]
      };
    end
    for (level = 1; level <= SUM_LEVELS; level = level + 1) begin : g_prefix
      for (g = 0; g < N_BOARDS; g = g + 1) begin : g_sum
        if (g >= (1 << (level - 1))) begin : g_add
          assign prefix_sum[level][BASE_W*g+:BASE_W] = add_capped(
              prefix_sum[level-1][BASE_W*g+:BASE_W],
              prefix_sum[level-1][BASE_W*(g-(1<<(level-1)))+:BASE_W]
          );
        end else begin : g_keep
          assign prefix_sum[level][BASE_W*g+:BASE_W] = prefix_sum[level-1][BASE_W*g+:BASE_W];
        end
      end
    end
    for (g = 0; g < N_BOARDS; g = g + 1) begin : g_base
      if (g == 0) begin : g_first
        assign board_base[0+:BASE_W] = {BASE_W{1'b0}};
      end else begin : g_later
        assign board_base[BASE_W*g+:BASE_W] = prefix_sum[SUM_LEVELS][BASE_W*(g-1)+:BASE_W];
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Packet hit walk
  // ---------------------------------------------------------------------------
  // The region's map is walked as an event's is. The first hit on a board
  // takes the board's base as its slot and every later one the slot after,
  // because a board is wholly in the region or out of it. The slot of the
  // next hit is registered, so only a packet's first hit reads the bases in
  // its own cycle. The first hit past slot 31 ends the hit words, and its
  // cycle sends the first map word instead, since such a record is
  // truncated.
  reg  [BASE_W*N_BOARDS-1:0] base_reg;
  reg  [               31:0] pkt_word_reg;
  reg  [        GROUP_W-1:0] pkt_group_reg;
  reg  [         GROUPS-1:0] pkt_groups_reg;
  reg  [        BOARD_W-1:0] pkt_board_reg;
  reg                        pkt_first_reg;
  reg  [         BASE_W-1:0] pkt_slot_reg;

  wire [               31:0] pkt_lowest;
  wire [               31:0] pkt_rest;
  wire [         GROUPS-1:0] region_nonzero;
  wire [         GROUPS-1:0] pkt_first_group;
  wire [         GROUPS-1:0] pkt_next_group;
  wire [        GROUP_W-1:0] pkt_first_index;
  wire [        GROUP_W-1:0] pkt_next_index;
  wire [         CHAN_W-1:0] pkt_channel;
  wire [               31:0] region_word     [  0:GROUPS-1];
  wire [         BASE_W-1:0] base_of         [0:N_BOARDS-1];
  wire                       pkt_next_upper;
  wire                       pkt_more;
  wire                       pkt_same_board;
  wire [        BOARD_W-1:0] pkt_first_board;
  wire [        BOARD_W-1:0] pkt_next_board;
  wire [         BASE_W-1:0] pkt_slot_full;
  wire                       pkt_kept;
  wire                       pkt_xonly;
  wire                       pkt_trunc;
  wire [                2:0] pkt_after_hits;
  wire [                2:0] pkt_after_drop;

  generate
    for (g = 0; g < GROUPS; g = g + 1) begin : g_region_group
      assign region_word[g]    = region_map_reg[32*g+:32];
      assign region_nonzero[g] = |region_map_reg[32*g+:32];
    end
    for (g = 0; g < N_BOARDS; g = g + 1) begin : g_base_of
      assign base_of[g] = base_reg[BASE_W*g+:BASE_W];
    end
  endgenerate

  assign pkt_lowest = pkt_word_reg & (~pkt_word_reg + 32'd1);
  assign pkt_rest = pkt_word_reg & ~pkt_lowest;
  assign pkt_first_group = region_nonzero & (~region_nonzero + {{(GROUPS - 1) {1'b0}}, 1'b1});
  assign pkt_next_group = pkt_groups_reg & (~pkt_groups_reg + {{(GROUPS - 1) {1'b0}}, 1'b1});
  assign pkt_first_index = encode_group(pkt_first_group);
  assign pkt_next_index = encode_group(pkt_next_group);
  generate
    if (GROUP_W + HIT_W < CHAN_W) begin : g_pkt_channel_pad
      assign pkt_channel = {
        {(CHAN_W - GROUP_W - HIT_W) {1'b0}}, pkt_group_reg, encode32(pkt_lowest)
      };
    end else begin : g_pkt_channel_full
      assign pkt_channel = {pkt_group_reg, encode32(pkt_lowest)};
    end
  endgenerate

  // Board of the first and of the next hit
  assign pkt_next_upper = ~|pkt_rest[15:0];
  assign pkt_more = (pkt_rest != 32'd0) | (pkt_groups_reg != {GROUPS{1'b0}});
  assign pkt_same_board = (pkt_rest != 32'd0) & (pkt_next_upper == pkt_board_reg[0]);
  assign pkt_first_board = {pkt_first_index, ~|region_word[pkt_first_index][15:0]};
  assign pkt_next_board  = (pkt_rest != 32'd0) ? {pkt_group_reg, pkt_next_upper} :
      {pkt_next_index, ~|region_word[pkt_next_index][15:0]};

  assign pkt_slot_full = pkt_first_reg ? base_of[pkt_board_reg] : pkt_slot_reg;
  assign pkt_kept = ~pkt_slot_full[BASE_W-1];

  // A no-data or double-error record is its crossing word alone
  assign pkt_xonly = pkt_flags_reg[`CTC_PKF_NODATA] | pkt_flags_reg[`CTC_PKF_DBE];
  assign pkt_trunc = pkt_flags_reg[`CTC_PKF_TRUNC];
  assign pkt_after_hits = pkt_trunc ? S_PKT_MAP : S_TRAILER;
  assign pkt_after_drop = (GROUPS > 1) ? S_PKT_MAP : S_TRAILER;

  // ---------------------------------------------------------------------------
  // Words
  // ---------------------------------------------------------------------------
  reg [WORD_W-1:0] word;
  wire [`CTC_SLOT_W-1:0] slot_now;
  wire [`CTC_SLOT_W-1:0] pkt_slot_now;
  wire [L1ID_W-1:0] hdr_l1id;
  wire hdr_l1id_na;
  wire hdr_frame;
  wire [11:0] trailer_num;

  assign slot_now     = hit_slot[hit_index_reg];
  assign pkt_slot_now = hit_slot[pkt_slot_full[HIT_W-1:0]];
  assign hdr_l1id     = cont_reg ? ev_l1id_reg : s_desc_l1id;
  assign hdr_l1id_na  = cont_reg ? ev_flags_reg[`CTC_EVF_L1ID_NA] : s_desc_flags[`CTC_EVF_L1ID_NA];
  assign hdr_frame    = ~cont_reg & s_desc_frame;
  assign trailer_num  = packet_reg ? pkt_num_reg :
      (ev_flags_reg[`CTC_EVF_L1ID_NA] ? 12'd0 : ev_l1id_reg[11:0]);

  always @(*) begin
    word = {WORD_W{1'b0}};
    case (state_reg)
      S_HDR0: begin
        if (packet_first) begin
          word[31:28] = `CTC_WT_PKT_HDR0;
          word[27:24] = s_pkt_mask;
          word[23:0]  = s_pkt_num;
        end else begin
          word[31:28] = hdr_frame ? `CTC_WT_FRAME_HDR0 : `CTC_WT_HDR0;
          word[27]    = hdr_l1id_na;
          word[23:0]  = hdr_l1id_na ? {L1ID_W{1'b0}} : hdr_l1id;
        end
      end
      S_HDR1: begin
        // A frame's flags carry LOST where an event's carry BUSY
        if (packet_reg) begin
          word[31:28] = `CTC_WT_PKT_HDR1;
          word[27:21] = pkt_flags_reg;
          word[11:0]  = pkt_bcid_reg;
        end else begin
          word[31:28] = ev_frame_reg ? `CTC_WT_FRAME_HDR1 : `CTC_WT_HDR1;
          word[27:21] = ev_flags_reg[HDR1_FLAGS_W-1:0];
          word[14:12] = ev_len_reg;
          word[11:0]  = ev_bcid_reg;
        end
      end
      S_XING: begin
        // A double-error record is reduced to its position and DBE. A
        // packet's record is at position 0 and counts the region only.
        word[31:28] = `CTC_WT_XING;
        word[27:25] = rec_pos_reg;
        word[23]    = rec_dbe;
        if (!rec_dbe) begin
          word[24]    = rec_nodata;
          word[22]    = s_drd_rec[R_TRUNC];
          word[21]    = s_drd_rec[R_OVF];
          word[20:12] = packet_reg ? pkt_count_reg : rec_count;
          word[11:0]  = s_drd_rec[R_BCID_LSB+:BCID_W];
        end
      end
      S_HIT: begin
        word[31:28] = `CTC_WT_HIT;
        word[24]    = slot_now[`CTC_SLOT_DOUBLE];
        word[23:16] = hit_channel;
        word[13:8]  = slot_now[`CTC_SLOT_FINE_LSB+:`CTC_FINE_W];
        word[5:0]   = slot_now[`CTC_SLOT_TOT_LSB+:`CTC_TOT_W];
      end
      S_MAP: begin
        word = map_word[map_index_reg];
      end
      S_TRAILER: begin
        word[31:28] = `CTC_WT_TRAILER;
        word[27:16] = trailer_num;
        word[15:0]  = ev_words_reg + 1'b1;
      end
      S_PKT_HIT: begin
        if (pkt_kept) begin
          word[31:28] = `CTC_WT_HIT;
          word[24]    = pkt_slot_now[`CTC_SLOT_DOUBLE];
          word[23:16] = pkt_channel;
          word[13:8]  = pkt_slot_now[`CTC_SLOT_FINE_LSB+:`CTC_FINE_W];
          word[5:0]   = pkt_slot_now[`CTC_SLOT_TOT_LSB+:`CTC_TOT_W];
        end else begin
          word = region_word[0];
        end
      end
      S_PKT_MAP: begin
        word = region_word[map_index_reg];
      end
      default: word = {WORD_W{1'b0}};
    endcase
  end

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  wire [HIT_W-1:0] hit_last;
  wire [      2:0] pkt_after_crossing;

  // Only the first 32 hits have slots
  assign hit_last = (rec_count >= HITS_KEPT) ? {HIT_W{1'b1}} : rec_count[HIT_W-1:0] - 1'b1;

  assign pkt_after_crossing = pkt_xonly ? S_TRAILER :
      ((|region_nonzero) ? S_PKT_HIT : pkt_after_hits);

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg        <= S_HDR0;
      cont_reg         <= 1'b0;
      cont_waiting_reg <= 1'b0;
      packet_reg       <= 1'b0;
      rec_here_reg     <= 1'b0;
    end else begin
      if (read_any) begin
        rec_here_reg <= 1'b0;
      end else if (s_drd_valid) begin
        rec_here_reg <= 1'b1;
      end
      if (take_event) begin
        cont_waiting_reg <= 1'b0;
      end else if (at_start && cont_reg) begin
        cont_waiting_reg <= 1'b1;
      end
      if (advance) begin
        case (state_reg)
          S_HDR0: begin
            state_reg  <= S_HDR1;
            packet_reg <= take_packet;
          end
          S_HDR1:  state_reg <= packet_reg ? S_XING : after_record;
          S_XING: begin
            if (packet_reg) state_reg <= pkt_after_crossing;
            else state_reg <= rec_xonly_reg ? after_record : S_HIT;
          end
          S_HIT: begin
            if (hit_index_reg == hit_last_reg) state_reg <= rec_trunc_reg ? S_MAP : after_record;
          end
          S_MAP: begin
            if (map_index_reg == LAST_GROUP) state_reg <= after_record;
          end
          S_TRAILER: begin
            state_reg <= S_HDR0;
            if (!packet_reg) cont_reg <= ev_left_reg > {{(COUNT_W - 1) {1'b0}}, 1'b1};
          end
          S_PKT_HIT: begin
            if (!pkt_kept) state_reg <= pkt_after_drop;
            else if (!pkt_more) state_reg <= pkt_after_hits;
          end
          S_PKT_MAP: begin
            if (map_index_reg == LAST_GROUP) state_reg <= S_TRAILER;
          end
          default: state_reg <= S_HDR0;
        endcase
      end
    end
  end

  // Event fields
  always @(posedge clk) begin
    if (advance) begin
      if (state_reg == S_HDR0) begin
        ev_words_reg <= {{(WORDS_W - 1) {1'b0}}, 1'b1};
      end else begin
        ev_words_reg <= ev_words_reg + 1'b1;
      end
    end
    if (take_desc) begin
      ev_l1id_reg  <= s_desc_l1id;
      ev_bcid_reg  <= s_desc_bcid;
      ev_flags_reg <= s_desc_flags;
      ev_frame_reg <= s_desc_frame;
      ev_len_reg   <= s_desc_len;
      ev_slot_reg  <= s_desc_slot;
      ev_left_reg  <= s_desc_count;
      ev_keep_reg  <= s_desc_keep;
      ev_xonly_reg <= s_desc_xing_only;
    end else if (advance_body && state_reg == S_TRAILER && !packet_reg) begin
      // Next event of a busy run
      ev_l1id_reg                    <= ev_l1id_reg + 1'b1;
      ev_bcid_reg                    <= {BCID_W{1'b0}};
      ev_flags_reg[`CTC_EVF_BCID_NA] <= 1'b1;
      ev_left_reg                    <= ev_left_reg - 1'b1;
    end else if (read_next) begin
      ev_keep_reg <= ev_keep_reg & ~next_onehot;
    end
  end

  // Packet fields
  always @(posedge clk) begin
    if (take_packet) begin
      pkt_num_reg   <= s_pkt_num[11:0];
      pkt_mask_reg  <= s_pkt_mask;
      pkt_bcid_reg  <= s_pkt_bcid;
      pkt_flags_reg <= s_pkt_flags;
      pkt_count_reg <= s_pkt_count;
      pkt_buf_reg   <= s_pkt_buf;
    end
  end

  // Record fields
  always @(posedge clk) begin
    if (take_packet) begin
      rec_pos_reg <= 3'd0;
    end else if (read_next) begin
      rec_pos_reg   <= next_pos;
      rec_xonly_reg <= |(ev_xonly_reg & next_onehot);
    end
    if (advance_body && state_reg == S_XING) begin
      rec_trunc_reg  <= s_drd_rec[R_TRUNC] & ~rec_dbe;
      hit_last_reg   <= hit_last;
      hit_index_reg  <= {HIT_W{1'b0}};
      map_index_reg  <= {GROUP_W{1'b0}};
      enc_word_reg   <= map_word[first_index];
      enc_group_reg  <= first_index;
      enc_groups_reg <= group_nonzero & ~first_group;
    end else if (advance_body && state_reg == S_HIT) begin
      hit_index_reg <= hit_index_reg + 1'b1;
      if (enc_rest == 32'd0) begin
        enc_word_reg   <= map_word[next_index];
        enc_group_reg  <= next_index;
        enc_groups_reg <= enc_groups_reg & ~next_group;
      end else begin
        enc_word_reg <= enc_rest;
      end
    end else if (advance_body && (state_reg == S_MAP || state_reg == S_PKT_MAP ||
                             (state_reg == S_PKT_HIT && !pkt_kept))) begin
      map_index_reg <= map_index_reg + 1'b1;
    end
  end

  // Packet walk
  // Data registers only, loaded at the crossing word, so reset stays off
  // their enables
  always @(posedge clk) begin
    if (walk_body && state_reg == S_XING && packet_reg) begin
      base_reg       <= board_base;
      pkt_word_reg   <= region_word[pkt_first_index];
      pkt_group_reg  <= pkt_first_index;
      pkt_groups_reg <= region_nonzero & ~pkt_first_group;
      pkt_board_reg  <= pkt_first_board;
      pkt_first_reg  <= 1'b1;
    end else if (walk_body && state_reg == S_PKT_HIT) begin
      pkt_board_reg <= pkt_next_board;
      pkt_first_reg <= 1'b0;
      pkt_slot_reg  <= pkt_same_board ? pkt_slot_full + 1'b1 : base_of[pkt_next_board];
      if (pkt_rest == 32'd0) begin
        pkt_word_reg   <= region_word[pkt_next_index];
        pkt_group_reg  <= pkt_next_index;
        pkt_groups_reg <= pkt_groups_reg & ~pkt_next_group;
      end else begin
        pkt_word_reg <= pkt_rest;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output queue
  // ---------------------------------------------------------------------------
  // Two entries decouple the sequencer from m_data_ready, so no path runs
  // from the ready input to the slot store.
  reg  [FIFO_W-1:0] fifo_mem        [0:1];
  reg               fifo_wr_ptr_reg;
  reg               fifo_rd_ptr_reg;
  reg               free_valid_reg;
  reg               pfree_valid_reg;
  reg  [SLOT_W-1:0] free_slot_reg;
  reg               start_valid_reg;

  wire              fifo_push;
  wire              fifo_pop;
  wire [FIFO_W-1:0] fifo_in;
  wire [FIFO_W-1:0] fifo_head;
  wire              free_request;
  wire              pfree_request;
  wire [SLOT_W-1:0] release_slot;

  // Every frame holds a slot, whatever its bit 6 says
  assign free_request = (state_reg == S_TRAILER) & ~packet_reg &
      (ev_frame_reg | ~ev_flags_reg[`CTC_EVF_BUSY]);
  assign pfree_request = (state_reg == S_TRAILER) & packet_reg;
  assign release_slot = packet_reg ? pkt_buf_reg : ev_slot_reg;
  assign fifo_push = advance;
  assign fifo_in = {
    (state_reg == S_HDR0) & ~packet_first,
    free_request,
    pfree_request,
    release_slot,
    state_reg == S_TRAILER,
    word
  };
  assign fifo_head = fifo_mem[fifo_rd_ptr_reg];
  assign fifo_pop = m_data_valid & m_data_ready;

  always @(posedge clk) begin
    if (fifo_push) fifo_mem[fifo_wr_ptr_reg] <= fifo_in;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      fifo_wr_ptr_reg <= 1'b0;
      fifo_rd_ptr_reg <= 1'b0;
      fifo_count_reg  <= 2'd0;
      free_valid_reg  <= 1'b0;
      pfree_valid_reg <= 1'b0;
      start_valid_reg <= 1'b0;
    end else begin
      if (fifo_push) fifo_wr_ptr_reg <= ~fifo_wr_ptr_reg;
      if (fifo_pop) fifo_rd_ptr_reg <= ~fifo_rd_ptr_reg;
      fifo_count_reg  <= fifo_count_reg + {1'b0, fifo_push} - {1'b0, fifo_pop};
      free_valid_reg  <= fifo_pop & fifo_head[Q_FREE];
      pfree_valid_reg <= fifo_pop & fifo_head[Q_PFREE];
      start_valid_reg <= fifo_pop & fifo_head[Q_START];
    end
  end

  // Slots and buffers share the release number, since one trailer frees one
  always @(posedge clk) begin
    if (fifo_pop) free_slot_reg <= fifo_head[WORD_W+1+:SLOT_W];
  end

  assign m_data        = fifo_head[WORD_W-1:0];
  assign m_data_last   = fifo_head[WORD_W];
  assign m_data_valid  = (fifo_count_reg != 2'd0) & rst_n;
  assign m_free_valid  = free_valid_reg;
  assign m_free_slot   = free_slot_reg;
  assign m_pfree_valid = pfree_valid_reg;
  assign m_pfree_buf   = free_slot_reg;
  assign m_start_valid = start_valid_reg;

endmodule

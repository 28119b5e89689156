// =============================================================================
// ctc_pack.v : readout event packer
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
    output wire                      m_pfree_valid,
    output wire [ `CTC_R3_BUF_W-1:0] m_pfree_buf,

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
  localparam COUNT_W = `CTC_RUN_CNT_W;
  localparam WORD_W = `CTC_WORD_W;
  localparam HITS = `CTC_REC_SLOTS;
  localparam HIT_W = 5;
  localparam GROUPS = N_CH / 32;
  localparam GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam CHAN_W = 8;
  localparam WORDS_W = 16;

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

  // Output queue entry: header 0, free request, slot, last, word
  localparam FIFO_W = 1 + 1 + SLOT_W + 1 + WORD_W;
  localparam Q_START = FIFO_W - 1;
  localparam Q_FREE = FIFO_W - 2;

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

  reg  [        1:0] fifo_count_reg;

  wire               space;
  wire               advance;
  wire               rec_here;
  wire               record_end;
  wire               read_next;
  wire [WIN_MAX-1:0] next_onehot;
  wire [        2:0] next_pos;
  wire [        2:0] after_record;

  assign space = fifo_count_reg != 2'd2;
  assign rec_here = rec_here_reg | s_drd_valid;
  assign advance = rst_n & space & (
      ((state_reg == S_HDR0) & (cont_reg | s_desc_valid)) |
      ((state_reg == S_XING) & rec_here) |
      (state_reg == S_HDR1) | (state_reg == S_HIT) | (state_reg == S_MAP) |
      (state_reg == S_TRAILER));

  assign s_desc_ready = rst_n & space & (state_reg == S_HDR0) & ~cont_reg;

  // Last word of the current record
  assign record_end = ((state_reg == S_XING) & rec_xonly_reg) |
      ((state_reg == S_HIT) & (hit_index_reg == hit_last_reg) & ~rec_trunc_reg) |
      ((state_reg == S_MAP) & (map_index_reg == LAST_GROUP));

  // Each kept record is read in the cycle of the word before its first one
  assign next_onehot = ev_keep_reg & (~ev_keep_reg + {{(WIN_MAX - 1) {1'b0}}, 1'b1});
  assign next_pos = encode_pos(next_onehot);
  assign read_next = advance & ((state_reg == S_HDR1) | record_end) & (|ev_keep_reg);
  assign after_record = (|ev_keep_reg) ? S_XING : S_TRAILER;

  assign m_drd_valid = read_next;
  assign m_drd_slot = ev_slot_reg;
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
  // Words
  // ---------------------------------------------------------------------------
  reg [WORD_W-1:0] word;
  wire [`CTC_SLOT_W-1:0] slot_now;
  wire [L1ID_W-1:0] hdr_l1id;
  wire hdr_frame;

  assign slot_now  = hit_slot[hit_index_reg];
  assign hdr_l1id  = cont_reg ? ev_l1id_reg : s_desc_l1id;
  assign hdr_frame = ~cont_reg & s_desc_frame;

  always @(*) begin
    word = {WORD_W{1'b0}};
    case (state_reg)
      S_HDR0: begin
        word[31:28] = hdr_frame ? `CTC_WT_FRAME_HDR0 : `CTC_WT_HDR0;
        word[23:0]  = hdr_l1id;
      end
      S_HDR1: begin
        // A frame's flags carry LOST where an event's carry BUSY
        word[31:28] = ev_frame_reg ? `CTC_WT_FRAME_HDR1 : `CTC_WT_HDR1;
        word[27:21] = ev_flags_reg;
        word[14:12] = ev_len_reg;
        word[11:0]  = ev_bcid_reg;
      end
      S_XING: begin
        // A double-error record is reduced to its position and DBE
        word[31:28] = `CTC_WT_XING;
        word[27:25] = rec_pos_reg;
        word[23]    = rec_dbe;
        if (!rec_dbe) begin
          word[24]    = rec_nodata;
          word[22]    = s_drd_rec[R_TRUNC];
          word[21]    = s_drd_rec[R_OVF];
          word[20:12] = rec_count;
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
        word[27:16] = ev_l1id_reg[11:0];
        word[15:0]  = ev_words_reg + 1'b1;
      end
      default: word = {WORD_W{1'b0}};
    endcase
  end

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  wire [HIT_W-1:0] hit_last;

  // Only the first 32 hits have slots
  assign hit_last = (rec_count >= HITS_KEPT) ? {HIT_W{1'b1}} : rec_count[HIT_W-1:0] - 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg    <= S_HDR0;
      cont_reg     <= 1'b0;
      rec_here_reg <= 1'b0;
    end else begin
      if (read_next) begin
        rec_here_reg <= 1'b0;
      end else if (s_drd_valid) begin
        rec_here_reg <= 1'b1;
      end
      if (advance) begin
        case (state_reg)
          S_HDR0:  state_reg <= S_HDR1;
          S_HDR1:  state_reg <= after_record;
          S_XING:  state_reg <= rec_xonly_reg ? after_record : S_HIT;
          S_HIT: begin
            if (hit_index_reg == hit_last_reg) state_reg <= rec_trunc_reg ? S_MAP : after_record;
          end
          S_MAP: begin
            if (map_index_reg == LAST_GROUP) state_reg <= after_record;
          end
          S_TRAILER: begin
            state_reg <= S_HDR0;
            cont_reg  <= ev_left_reg > {{(COUNT_W - 1) {1'b0}}, 1'b1};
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
    if (advance && state_reg == S_HDR0 && !cont_reg) begin
      ev_l1id_reg  <= s_desc_l1id;
      ev_bcid_reg  <= s_desc_bcid;
      ev_flags_reg <= s_desc_flags;
      ev_frame_reg <= s_desc_frame;
      ev_len_reg   <= s_desc_len;
      ev_slot_reg  <= s_desc_slot;
      ev_left_reg  <= s_desc_count;
      ev_keep_reg  <= s_desc_keep;
      ev_xonly_reg <= s_desc_xing_only;
    end else if (advance && state_reg == S_TRAILER) begin
      // Next event of a busy run
      ev_l1id_reg                    <= ev_l1id_reg + 1'b1;
      ev_bcid_reg                    <= {BCID_W{1'b0}};
      ev_flags_reg[`CTC_EVF_BCID_NA] <= 1'b1;
      ev_left_reg                    <= ev_left_reg - 1'b1;
    end else if (read_next) begin
      ev_keep_reg <= ev_keep_reg & ~next_onehot;
    end
  end

  // Record fields
  always @(posedge clk) begin
    if (read_next) begin
      rec_pos_reg   <= next_pos;
      rec_xonly_reg <= |(ev_xonly_reg & next_onehot);
    end
    if (advance && state_reg == S_XING) begin
      rec_trunc_reg  <= s_drd_rec[R_TRUNC] & ~rec_dbe;
      hit_last_reg   <= hit_last;
      hit_index_reg  <= {HIT_W{1'b0}};
      map_index_reg  <= {GROUP_W{1'b0}};
      enc_word_reg   <= map_word[first_index];
      enc_group_reg  <= first_index;
      enc_groups_reg <= group_nonzero & ~first_group;
    end else if (advance && state_reg == S_HIT) begin
      hit_index_reg <= hit_index_reg + 1'b1;
      if (enc_rest == 32'd0) begin
        enc_word_reg   <= map_word[next_index];
        enc_group_reg  <= next_index;
        enc_groups_reg <= enc_groups_reg & ~next_group;
      end else begin
        enc_word_reg <= enc_rest;
      end
    end else if (advance && state_reg == S_MAP) begin
      map_index_reg <= map_index_reg + 1'b1;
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
  reg  [SLOT_W-1:0] free_slot_reg;
  reg               start_valid_reg;

  wire              fifo_push;
  wire              fifo_pop;
  wire [FIFO_W-1:0] fifo_in;
  wire [FIFO_W-1:0] fifo_head;
  wire              free_request;

  // Every frame holds a slot, whatever its bit 6 says
  assign free_request = (state_reg == S_TRAILER) & (ev_frame_reg | ~ev_flags_reg[`CTC_EVF_BUSY]);
  assign fifo_push = advance;
  assign fifo_in = {state_reg == S_HDR0, free_request, ev_slot_reg, state_reg == S_TRAILER, word};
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
      start_valid_reg <= 1'b0;
    end else begin
      if (fifo_push) fifo_wr_ptr_reg <= ~fifo_wr_ptr_reg;
      if (fifo_pop) fifo_rd_ptr_reg <= ~fifo_rd_ptr_reg;
      fifo_count_reg  <= fifo_count_reg + {1'b0, fifo_push} - {1'b0, fifo_pop};
      free_valid_reg  <= fifo_pop & fifo_head[Q_FREE];
      start_valid_reg <= fifo_pop & fifo_head[Q_START];
    end
  end

  always @(posedge clk) begin
    if (fifo_pop) free_slot_reg <= fifo_head[WORD_W+1+:SLOT_W];
  end

  assign m_data        = fifo_head[WORD_W-1:0];
  assign m_data_last   = fifo_head[WORD_W];
  assign m_data_valid  = (fifo_count_reg != 2'd0) & rst_n;
  assign m_free_valid  = free_valid_reg;
  assign m_free_slot   = free_slot_reg;
  assign m_start_valid = start_valid_reg;

  assign s_pkt_ready   = 1'b0;
  assign m_drd_buf     = 1'b0;
  assign m_pfree_valid = 1'b0;
  assign m_pfree_buf   = {`CTC_R3_BUF_W{1'b0}};

endmodule

// =============================================================================
// ctc_match.v : level-1 window and frame reader, three-bunch counts
// =============================================================================
`include "ctc_defs.vh"

module ctc_match #(
    parameter N_BOARDS = 16
) (
    input  wire                                   clk,
    input  wire                                   rst_n,
    input  wire                                   s_l1a_valid,
    input  wire [                `CTC_XING_W-1:0] s_l1a_trig,
    input  wire [                `CTC_XING_W-1:0] s_l1a_first,
    input  wire [             `CTC_WIN_LEN_W-1:0] s_l1a_len,
    input  wire                                   s_str_valid,
    input  wire [                `CTC_XING_W-1:0] s_str_first,
    input  wire [           `CTC_FRAME_LEN_W-1:0] s_str_len,
    input  wire [                `CTC_BCID_W-1:0] s_str_bcid,
    input  wire                                   s_r3_valid,
    input  wire [                `CTC_XING_W-1:0] s_r3_trig,
    input  wire [                              2:0] i_admit,
    output wire                                   m_rd_valid,
    input  wire                                   m_rd_ready,
    output wire [                `CTC_XING_W-1:0] m_rd_xing,
    input  wire                                   s_rd_valid,
    input  wire [`CTC_REC_W(16 * N_BOARDS) - 1:0] s_rd_rec,
    input  wire [            `CTC_REC_FLAG_W-1:0] s_rd_flags,
    output wire                                   m_rec_valid,
    input  wire                                   m_rec_ready,
    output wire [`CTC_REC_W(16 * N_BOARDS) - 1:0] m_rec,
    output wire [            `CTC_REC_FLAG_W-1:0] m_rec_flags,
    output wire                                   m_rec_last,
    output wire [                `CTC_BCID_W-1:0] m_rec_bcid,
    output wire                                   m_rec_bcid_na,
    output wire                                   m_tb_valid,
    output wire [                `CTC_XING_W-1:0] m_tb_trig,
    output wire [              15 * N_BOARDS-1:0] m_tb_counts
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam N_CH = 16 * N_BOARDS;
  localparam REC_W = `CTC_REC_W(N_CH);
  localparam XING_W = `CTC_XING_W;
  localparam BCID_W = `CTC_BCID_W;
  localparam FLAG_W = `CTC_REC_FLAG_W;
  localparam POS_W = 3;
  localparam TB_W = `CTC_TB_COUNT_W;
  localparam TB_BUNCHES = 3;
  localparam BOARD_CH = `CTC_CH_PER_BOARD;

  // Request queue, every kind in release order
  localparam QUEUE_DEPTH = 16;
  localparam QUEUE_PTR_W = 4;
  localparam QUEUE_W = XING_W + 4 * POS_W + 2 + BCID_W;

  // Read tags between request and response
  localparam READ_LATENCY = 3;
  localparam TAG_W = XING_W + 2 + POS_W + 2 + BCID_W;

  // Window records waiting for the derandomizer
  localparam OUT_DEPTH = 6;
  localparam OUT_PTR_W = 3;
  localparam OUT_W = REC_W + FLAG_W + 1 + BCID_W + 1;

  // Three-bunch slot codes
  localparam [POS_W-1:0] TB_TRIG = 3'd1;
  localparam [POS_W-1:0] TB_AFTER = 3'd2;
  localparam [POS_W-1:0] TB_NONE = 3'd7;

  // Admission bits from the derandomizer
  localparam ADMIT_STR = 0;
  localparam ADMIT_L1A = 1;
  localparam ADMIT_R3 = 2;

  // ---------------------------------------------------------------------------
  // L1A geometry
  // ---------------------------------------------------------------------------
  // Each L1A reads one run of crossings from START: the window plus T-1 and
  // T+1 where they fall outside it, at most 6 records.
  wire [ POS_W-1:0] l1a_pre;
  wire [ POS_W-1:0] l1a_post;
  wire              l1a_extra_before;
  wire              l1a_extra_after;
  wire [XING_W-1:0] l1a_start;
  wire [ POS_W-1:0] l1a_win_first;
  wire [ POS_W-1:0] l1a_win_last;
  wire [ POS_W-1:0] l1a_trig_pos;
  wire [ POS_W-1:0] l1a_read_last;

  assign l1a_pre          = s_l1a_trig[POS_W-1:0] - s_l1a_first[POS_W-1:0];
  assign l1a_post         = s_l1a_len - l1a_pre - 3'd1;
  assign l1a_extra_before = (l1a_pre == 3'd0);
  assign l1a_extra_after  = (l1a_post == 3'd0);
  assign l1a_start        = l1a_extra_before ? s_l1a_trig - 1'b1 : s_l1a_first;
  assign l1a_win_first    = {2'b00, l1a_extra_before};
  assign l1a_win_last     = l1a_win_first + s_l1a_len - 3'd1;
  assign l1a_trig_pos     = l1a_win_first + l1a_pre;
  assign l1a_read_last    = l1a_win_last + {2'b00, l1a_extra_after};

  // ---------------------------------------------------------------------------
  // Request entries
  // ---------------------------------------------------------------------------
  // A stream request reads its frame as one window, with no trigger position,
  // and carries the BCID of its first crossing. A regional request reads the
  // single record T as a window and takes its BCID from that record.
  wire [  POS_W-1:0] str_last;
  wire [QUEUE_W-1:0] str_request;
  wire [QUEUE_W-1:0] l1a_request;
  wire [QUEUE_W-1:0] r3_request;

  assign str_last = s_str_len - 3'd1;
  assign str_request = {
    s_str_first, {POS_W{1'b0}}, str_last, {POS_W{1'b0}}, str_last, 2'b10, s_str_bcid
  };
  assign l1a_request = {
    l1a_start, l1a_win_first, l1a_win_last, l1a_trig_pos, l1a_read_last, 2'b00, {BCID_W{1'b0}}
  };
  assign r3_request = {s_r3_trig, {(4 * POS_W) {1'b0}}, 2'b01, {BCID_W{1'b0}}};

  // Admitted requests of one cycle packed in release order: stream, L1A, R3.
  // A refused request gets no reads and so no three-bunch update.
  wire               str_push;
  wire               l1a_push;
  wire               r3_push;
  wire [        1:0] push_count;
  wire [QUEUE_W-1:0] push_entry       [0:2];

  assign str_push      = s_str_valid & i_admit[ADMIT_STR];
  assign l1a_push      = s_l1a_valid & i_admit[ADMIT_L1A];
  assign r3_push       = s_r3_valid & i_admit[ADMIT_R3];
  assign push_count    = {1'b0, str_push} + {1'b0, l1a_push} + {1'b0, r3_push};
  assign push_entry[0] = str_push ? str_request : l1a_push ? l1a_request : r3_request;
  assign push_entry[1] = (str_push & l1a_push) ? l1a_request : r3_request;
  assign push_entry[2] = r3_request;

  // ---------------------------------------------------------------------------
  // Request queue
  // ---------------------------------------------------------------------------
  reg  [    QUEUE_W-1:0] queue_mem        [0:QUEUE_DEPTH-1];
  reg  [QUEUE_PTR_W-1:0] queue_wr_ptr_reg;
  reg  [QUEUE_PTR_W-1:0] queue_rd_ptr_reg;
  reg  [  QUEUE_PTR_W:0] queue_count_reg;
  wire [            1:0] queue_push;
  wire                   queue_pop;
  wire                   queue_empty;
  wire [    QUEUE_W-1:0] queue_head;

  // Every queued request is one of the 16 admitted requests that the
  // derandomizer still expects records for, so an admitted push always
  // finds room
  assign queue_empty = (queue_count_reg == {(QUEUE_PTR_W + 1) {1'b0}});
  assign queue_push  = push_count;
  assign queue_head  = queue_mem[queue_rd_ptr_reg];

  integer place;
  always @(posedge clk) begin
    for (place = 0; place < 3; place = place + 1) begin
      if (place[1:0] < queue_push)
        queue_mem[queue_wr_ptr_reg+place[QUEUE_PTR_W-1:0]] <= push_entry[place];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      queue_wr_ptr_reg <= {QUEUE_PTR_W{1'b0}};
      queue_rd_ptr_reg <= {QUEUE_PTR_W{1'b0}};
      queue_count_reg  <= {(QUEUE_PTR_W + 1) {1'b0}};
    end else begin
      queue_wr_ptr_reg <= queue_wr_ptr_reg + {2'b00, queue_push};
      if (queue_pop) queue_rd_ptr_reg <= queue_rd_ptr_reg + 1'b1;
      queue_count_reg <= queue_count_reg + {3'b000, queue_push} - {4'b0000, queue_pop};
    end
  end

  // ---------------------------------------------------------------------------
  // Read issue
  // ---------------------------------------------------------------------------
  wire [XING_W-1:0] head_start;
  wire [ POS_W-1:0] head_win_first;
  wire [ POS_W-1:0] head_win_last;
  wire [ POS_W-1:0] head_trig_pos;
  wire [ POS_W-1:0] head_read_last;
  wire              head_stream;
  wire              head_r3;
  wire [BCID_W-1:0] head_bcid;

  assign {head_start, head_win_first, head_win_last, head_trig_pos, head_read_last, head_stream,
          head_r3, head_bcid} = queue_head;

  reg  [  POS_W-1:0] position_reg;
  reg                issue_valid_reg;
  reg  [ XING_W-1:0] issue_xing_reg;
  reg                issue_window_reg;
  reg                issue_win_last_reg;
  reg  [  POS_W-1:0] issue_bunch_reg;
  reg                issue_stream_reg;
  reg                issue_r3_reg;
  reg  [ BCID_W-1:0] issue_bcid_reg;
  reg  [OUT_PTR_W:0] reserved_reg;
  wire               issue_window;
  wire               issue_win_last;
  wire [  POS_W-1:0] issue_bunch;
  wire               issue_request_last;
  wire               issue_free;
  wire               issue_room;
  wire               issue_load;
  wire               out_pop;

  assign issue_window       = (position_reg >= head_win_first) && (position_reg <= head_win_last);
  assign issue_win_last     = (position_reg == head_win_last);
  assign issue_bunch        = (head_stream | head_r3) ? TB_NONE : position_reg + 3'd1 - head_trig_pos;
  assign issue_request_last = (position_reg == head_read_last);

  // A window read needs a free output entry reserved before it is issued
  assign issue_free         = ~issue_valid_reg | m_rd_ready;
  assign issue_room         = ~issue_window | (reserved_reg != OUT_DEPTH[OUT_PTR_W:0]);
  assign issue_load         = issue_free & ~queue_empty & issue_room;
  assign queue_pop          = issue_load & issue_request_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      position_reg    <= {POS_W{1'b0}};
      issue_valid_reg <= 1'b0;
    end else begin
      if (issue_load) position_reg <= issue_request_last ? {POS_W{1'b0}} : position_reg + 1'b1;
      if (issue_free) issue_valid_reg <= issue_load;
    end
  end

  always @(posedge clk) begin
    if (issue_load) begin
      issue_xing_reg     <= head_start + {{(XING_W - POS_W) {1'b0}}, position_reg};
      issue_window_reg   <= issue_window;
      issue_win_last_reg <= issue_win_last;
      issue_bunch_reg    <= issue_bunch;
      issue_stream_reg   <= head_stream;
      issue_r3_reg       <= head_r3;
      issue_bcid_reg     <= head_bcid;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      reserved_reg <= {(OUT_PTR_W + 1) {1'b0}};
    end else begin
      case ({
        issue_load & issue_window, out_pop
      })
        2'b10:   reserved_reg <= reserved_reg + 1'b1;
        2'b01:   reserved_reg <= reserved_reg - 1'b1;
        default: reserved_reg <= reserved_reg;
      endcase
    end
  end

  assign m_rd_valid = issue_valid_reg & rst_n;
  assign m_rd_xing  = issue_xing_reg;

  // ---------------------------------------------------------------------------
  // Tags of reads in flight
  // ---------------------------------------------------------------------------
  // The buffer answers a fixed READ_LATENCY cycles after it accepts a read,
  // so each tag travels down a delay line and meets its response there.
  reg     [ TAG_W-1:0] tag_reg       [0:READ_LATENCY-1];
  wire    [XING_W-1:0] resp_xing;
  wire                 resp_window;
  wire                 resp_win_last;
  wire    [ POS_W-1:0] resp_bunch;
  wire                 resp_stream;
  wire                 resp_r3;
  wire    [BCID_W-1:0] resp_str_bcid;

  integer              stage;
  always @(posedge clk) begin
    tag_reg[0] <= {
      issue_xing_reg,
      issue_window_reg,
      issue_win_last_reg,
      issue_bunch_reg,
      issue_stream_reg,
      issue_r3_reg,
      issue_bcid_reg
    };
    for (stage = 1; stage < READ_LATENCY; stage = stage + 1) begin
      tag_reg[stage] <= tag_reg[stage-1];
    end
  end

  assign {resp_xing, resp_window, resp_win_last, resp_bunch, resp_stream, resp_r3, resp_str_bcid} =
      tag_reg[READ_LATENCY-1];

  // ---------------------------------------------------------------------------
  // Event and frame BCID
  // ---------------------------------------------------------------------------
  // Record T comes back no later than the last window record of its L1A. A
  // frame takes the BCID of its request and always has one. The one record
  // of a regional request is its T.
  wire              resp_is_trig;
  wire [BCID_W-1:0] resp_bcid;
  reg  [BCID_W-1:0] trig_bcid_reg;
  reg               trig_nodata_reg;
  reg  [XING_W-1:0] trig_xing_reg;
  wire [BCID_W-1:0] last_bcid;
  wire              last_bcid_na;

  assign resp_is_trig = s_rd_valid & (resp_bunch == TB_TRIG);
  assign resp_bcid    = s_rd_rec[`CTC_REC_BCID_LSB(N_CH)+:BCID_W];

  always @(posedge clk) begin
    if (resp_is_trig) begin
      trig_bcid_reg   <= resp_bcid;
      trig_nodata_reg <= s_rd_flags[`CTC_REC_FLAG_NODATA] | s_rd_flags[`CTC_REC_FLAG_DBE];
      trig_xing_reg   <= resp_xing;
    end
  end

  assign last_bcid = resp_stream ? resp_str_bcid :
      (resp_is_trig | resp_r3) ? resp_bcid : trig_bcid_reg;
  assign last_bcid_na = resp_stream ? 1'b0 :
      (resp_is_trig | resp_r3) ? (s_rd_flags[`CTC_REC_FLAG_NODATA] | s_rd_flags[`CTC_REC_FLAG_DBE]) :
      trig_nodata_reg;

  // ---------------------------------------------------------------------------
  // Output queue
  // ---------------------------------------------------------------------------
  reg  [OUT_DEPTH*OUT_W-1:0] out_mem;
  reg  [        OUT_W-1:0] out_head;
  reg  [    OUT_PTR_W-1:0] out_wr_ptr_reg;
  reg  [    OUT_PTR_W-1:0] out_rd_ptr_reg;
  reg  [      OUT_PTR_W:0] out_count_reg;
  wire [    OUT_DEPTH-1:0] out_wr_sel;
  wire [    OUT_DEPTH-1:0] out_rd_sel;
  wire                     out_push;
  wire [        OUT_W-1:0] out_entry;
  integer                  out_index;

  // Six entries, so the pointers wrap by hand
  function [OUT_PTR_W-1:0] out_ptr_next;
    input [OUT_PTR_W-1:0] pointer;
    begin
      out_ptr_next = (pointer == OUT_DEPTH[OUT_PTR_W-1:0] - 1'b1) ? {OUT_PTR_W{1'b0}} : pointer + 1'b1;
    end
  endfunction

  // Entries are flops, one-hot addressed
  assign out_wr_sel = {{(OUT_DEPTH - 1) {1'b0}}, 1'b1} << out_wr_ptr_reg;
  assign out_rd_sel = {{(OUT_DEPTH - 1) {1'b0}}, 1'b1} << out_rd_ptr_reg;
  assign out_push = s_rd_valid & resp_window;
  assign out_pop = m_rec_valid & m_rec_ready;
  assign out_entry = {
    s_rd_rec,
    s_rd_flags,
    resp_win_last,
    last_bcid & {BCID_W{resp_win_last}},
    last_bcid_na & resp_win_last
  };

  always @(posedge clk) begin
    for (out_index = 0; out_index < OUT_DEPTH; out_index = out_index + 1) begin
      if (out_push && out_wr_sel[out_index]) out_mem[out_index*OUT_W+:OUT_W] <= out_entry;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      out_wr_ptr_reg <= {OUT_PTR_W{1'b0}};
      out_rd_ptr_reg <= {OUT_PTR_W{1'b0}};
      out_count_reg  <= {(OUT_PTR_W + 1) {1'b0}};
    end else begin
      if (out_push) out_wr_ptr_reg <= out_ptr_next(out_wr_ptr_reg);
      if (out_pop) out_rd_ptr_reg <= out_ptr_next(out_rd_ptr_reg);
      case ({
        out_push, out_pop
      })
        2'b10:   out_count_reg <= out_count_reg + 1'b1;
        2'b01:   out_count_reg <= out_count_reg - 1'b1;
        default: out_count_reg <= out_count_reg;
      endcase
    end
  end

  assign m_rec_valid = (out_count_reg != {(OUT_PTR_W + 1) {1'b0}}) & rst_n;
  always @(*) begin
    out_head = out_mem[0+:OUT_W];
    for (out_index = 1; out_index < OUT_DEPTH; out_index = out_index + 1) begin
      if (out_rd_sel[out_index]) out_head = out_mem[out_index*OUT_W+:OUT_W];
    end
  end

  assign {m_rec, m_rec_flags, m_rec_last, m_rec_bcid, m_rec_bcid_na} = out_head;

  // ---------------------------------------------------------------------------
  // Three-bunch counts
  // ---------------------------------------------------------------------------
  // No-data and uncorrectable records arrive empty, so they count 0 here
  reg     [           N_BOARDS*TB_W-1:0] board_hits;
  reg     [TB_BUNCHES*N_BOARDS*TB_W-1:0] counts_reg;
  reg                                    tb_valid_reg;

  integer                                board;
  integer                                channel;
  always @(*) begin
    board_hits = {(N_BOARDS * TB_W) {1'b0}};
    for (board = 0; board < N_BOARDS; board = board + 1) begin
      for (channel = 0; channel < BOARD_CH; channel = channel + 1) begin
        board_hits[board*TB_W+:TB_W] = board_hits[board*TB_W+:TB_W] +
            {{(TB_W - 1) {1'b0}}, s_rd_rec[`CTC_REC_MAP_LSB+board*BOARD_CH+channel]};
      end
    end
  end

  genvar bunch;
  genvar slot;
  generate
    for (bunch = 0; bunch < TB_BUNCHES; bunch = bunch + 1) begin : g_bunch
      localparam [POS_W-1:0] BUNCH_ID = bunch;
      for (slot = 0; slot < N_BOARDS; slot = slot + 1) begin : g_board
        always @(posedge clk) begin
          if (s_rd_valid && (resp_bunch == BUNCH_ID)) begin
            counts_reg[(TB_BUNCHES*slot+bunch)*TB_W+:TB_W] <= board_hits[slot*TB_W+:TB_W];
          end
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      tb_valid_reg <= 1'b0;
    end else begin
      tb_valid_reg <= s_rd_valid & (resp_bunch == TB_AFTER);
    end
  end

  assign m_tb_valid  = tb_valid_reg & rst_n;
  assign m_tb_trig   = trig_xing_reg;
  assign m_tb_counts = counts_reg;

endmodule

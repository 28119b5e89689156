// =============================================================================
// ctc_derand_slots.v : slot decisions, frame limits and lost frames
// =============================================================================
`include "ctc_defs.vh"

module ctc_derand_slots (
    input wire clk,
    input wire rst_n,

    // Time base
    input wire [`CTC_PHASE_W-1:0] i_phase,

    // Oldest request without a decision
    input wire s_req_valid,
    input wire s_req_frame,
    input wire s_req_due,
    input wire s_req_refused,

    // Decision
    output wire                      o_decide,
    output wire                      o_take,
    output wire [`CTC_SLOT_ID_W-1:0] o_slot,
    output wire                      o_busy_event,
    output wire                      o_lost_flag,

    // Slot returns and header-0 transfers
    input wire                      s_free_valid,
    input wire [`CTC_SLOT_ID_W-1:0] s_free_slot,
    input wire                      s_demote_valid,
    input wire [`CTC_SLOT_ID_W-1:0] s_demote_slot,
    input wire                      s_start_valid,

    // Configuration
    input wire [   `CTC_BUSY_THR_W-1:0] i_busy_threshold,
    input wire [`CTC_STREAM_SLOTS_W-1:0] i_stream_slots,

    // Status
    input  wire                    i_clear,
    output wire                    o_busy,
    output wire [`CTC_SLOT_ID_W:0] o_free_count,
    output wire                    o_stream_lost,
    output wire [ `CTC_REG_DW-1:0] o_lost_count
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam SLOTS = `CTC_SLOTS;
  localparam SLOT_W = `CTC_SLOT_ID_W;
  localparam FREE_W = SLOT_W + 1;
  localparam HELD_W = `CTC_STREAM_SLOTS_W;
  localparam REG_DW = `CTC_REG_DW;

  // A busy run holds up to 2^32 L1As in each of its 16 entries, so the count
  // of requests waiting for their header 0 needs more than 36 bits
  localparam WAIT_W = 40;

  localparam [FREE_W-1:0] ALL_FREE = SLOTS;
  localparam [WAIT_W-1:0] REQ_LIMIT = `CTC_REQ_LIMIT;
  localparam [SLOTS-1:0] ONE_SLOT = {{(SLOTS - 1) {1'b0}}, 1'b1};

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
  // Decision
  // ---------------------------------------------------------------------------
  reg  [ SLOTS-1:0] free_mask_reg;
  reg  [FREE_W-1:0] free_count_reg;
  reg  [ SLOTS-1:0] frame_mask_reg;
  reg  [HELD_W-1:0] frames_held_reg;
  reg  [WAIT_W-1:0] waiting_reg;
  reg               waiting_up_reg;
  reg               lost_pending_reg;
  reg               busy_reg;

  wire              decide_l1a;
  wire              decide_frame;
  wire              decide;
  wire              slot_available;
  wire              frame_room;
  wire              request_room;
  wire              take_frame;
  wire              frame_lost;
  wire              take_slot;
  wire              decide_busy;
  wire [ SLOTS-1:0] alloc_onehot;
  wire [SLOT_W-1:0] alloc_slot;

  // A request held since its phase, or whose crossing ended before it, is
  // due and goes at once, so a cut crossing adds no lag to later requests
  assign decide_l1a = s_req_valid & ~s_req_frame & (s_req_due | (i_phase == `CTC_L1A_PHASE));
  assign decide_frame = s_req_valid & s_req_frame & (s_req_due | (i_phase == `CTC_FRAME_PHASE));
  assign decide = decide_l1a | decide_frame;
  assign slot_available = |free_mask_reg;
  assign frame_room = frames_held_reg < i_stream_slots;
  assign request_room   = waiting_up_reg ? (waiting_reg < REQ_LIMIT - 1'b1) : (waiting_reg < REQ_LIMIT);
  // A request refused at arrival has no records, so it never takes a slot
  assign take_frame = decide_frame & ~s_req_refused & slot_available & frame_room & request_room;
  assign frame_lost = decide_frame & ~take_frame;
  assign take_slot = (decide_l1a & ~s_req_refused & slot_available) | take_frame;
  assign decide_busy = decide_l1a & ~take_slot;
  assign alloc_onehot = free_mask_reg & (~free_mask_reg + ONE_SLOT);
  assign alloc_slot = encode_slot(alloc_onehot);

  assign o_decide = decide;
  assign o_take = take_slot;
  assign o_slot = alloc_slot;
  assign o_busy_event = decide_busy;
  assign o_lost_flag = lost_pending_reg;

  // ---------------------------------------------------------------------------
  // Free slots and busy
  // ---------------------------------------------------------------------------
  wire [ SLOTS-1:0] free_alloc;
  wire [ SLOTS-1:0] free_release;
  wire [ SLOTS-1:0] free_demote;
  wire [ SLOTS-1:0] free_mask_next;
  wire [FREE_W-1:0] free_count_next;

  assign free_alloc = take_slot ? alloc_onehot : {SLOTS{1'b0}};
  assign free_release = s_free_valid ? (ONE_SLOT << s_free_slot) : {SLOTS{1'b0}};
  assign free_demote = s_demote_valid ? (ONE_SLOT << s_demote_slot) : {SLOTS{1'b0}};
  assign free_mask_next = (free_mask_reg & ~free_alloc) | free_release | free_demote;
  assign free_count_next = free_count_reg - {{(FREE_W - 1) {1'b0}}, take_slot} +
      {{(FREE_W - 1) {1'b0}}, s_free_valid} + {{(FREE_W - 1) {1'b0}}, s_demote_valid};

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

  assign o_busy       = busy_reg & rst_n;
  assign o_free_count = free_count_reg;

  // ---------------------------------------------------------------------------
  // Slots held by frames
  // ---------------------------------------------------------------------------
  // A frame is never demoted, so only a trailer transfer returns its slot
  wire frame_freed;

  assign frame_freed = s_free_valid & frame_mask_reg[s_free_slot];

  always @(posedge clk) begin
    if (!rst_n) begin
      frame_mask_reg  <= {SLOTS{1'b0}};
      frames_held_reg <= {HELD_W{1'b0}};
    end else begin
      frame_mask_reg <= (frame_mask_reg & ~free_release) |
          (take_frame ? alloc_onehot : {SLOTS{1'b0}});
      frames_held_reg <= frames_held_reg + {{(HELD_W - 1) {1'b0}}, take_frame} -
          {{(HELD_W - 1) {1'b0}}, frame_freed};
    end
  end

  // ---------------------------------------------------------------------------
  // Requests waiting for their header 0
  // ---------------------------------------------------------------------------
  // Every L1A decision and every frame with a slot yields exactly one header 0
  // at the port, a busy run one per L1ID. The count takes a decision one cycle
  // late, to keep the request queue's read out of the counter, and the room
  // check adds that decision back. The counter steps by one at most, so each
  // bit toggles from a prefix of ones or zeros below it instead of a carry
  // chain through all 40 bits.
  wire              waiting_up;
  wire              waiting_inc;
  wire              waiting_dec;
  wire [WAIT_W-1:0] waiting_toggle;

  assign waiting_up  = decide_l1a | take_frame;
  assign waiting_inc = waiting_up_reg & ~s_start_valid;
  assign waiting_dec = s_start_valid & ~waiting_up_reg;

  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < WAIT_W; bit_index = bit_index + 1) begin : g_waiting
      if (bit_index == 0) begin : g_low
        assign waiting_toggle[bit_index] = waiting_inc | waiting_dec;
      end else begin : g_high
        assign waiting_toggle[bit_index] = (waiting_inc & (&waiting_reg[bit_index-1:0])) |
            (waiting_dec & ~(|waiting_reg[bit_index-1:0]));
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      waiting_reg    <= {WAIT_W{1'b0}};
      waiting_up_reg <= 1'b0;
    end else begin
      waiting_up_reg <= waiting_up;
      waiting_reg    <= waiting_reg ^ waiting_toggle;
    end
  end

  // ---------------------------------------------------------------------------
  // Lost frames
  // ---------------------------------------------------------------------------
  // A clear in the cycle of a lost frame empties the count and then counts it
  reg  [REG_DW-1:0] lost_count_reg;
  reg               stream_lost_reg;

  wire [REG_DW-1:0] lost_base;
  wire [  REG_DW:0] lost_sum;

  assign lost_base = i_clear ? {REG_DW{1'b0}} : lost_count_reg;
  assign lost_sum  = {1'b0, lost_base} + {{REG_DW{1'b0}}, frame_lost};

  always @(posedge clk) begin
    if (!rst_n) begin
      lost_count_reg   <= {REG_DW{1'b0}};
      stream_lost_reg  <= 1'b0;
      lost_pending_reg <= 1'b0;
    end else begin
      lost_count_reg <= lost_sum[REG_DW] ? {REG_DW{1'b1}} : lost_sum[REG_DW-1:0];
      if (frame_lost) begin
        stream_lost_reg <= 1'b1;
      end else if (i_clear) begin
        stream_lost_reg <= 1'b0;
      end
      if (frame_lost) begin
        lost_pending_reg <= 1'b1;
      end else if (take_frame) begin
        lost_pending_reg <= 1'b0;
      end
    end
  end

  assign o_stream_lost = stream_lost_reg;
  assign o_lost_count  = lost_count_reg;

endmodule

// =============================================================================
// ctc_derand_queue.v : descriptor queue and busy runs
// =============================================================================
`include "ctc_defs.vh"

module ctc_derand_queue (
    input wire clk,
    input wire rst_n,

    // Requests whose last record was taken
    input wire                      s_enq_valid,
    input wire                      s_enq_busy,
    input wire                      s_enq_frame,
    input wire                      s_enq_lost,
    input wire [`CTC_SLOT_ID_W-1:0] s_enq_slot,
    input wire [   `CTC_L1ID_W-1:0] s_enq_l1id,
    input wire [   `CTC_BCID_W-1:0] s_enq_bcid,
    input wire                      s_enq_bcid_na,
    input wire [               4:0] s_enq_flags,
    input wire [  `CTC_WIN_MAX-1:0] s_enq_keep,
    input wire [  `CTC_WIN_MAX-1:0] s_enq_xing_only,
    input wire [               2:0] s_enq_len,
    input wire [`CTC_REFUSED_CNT_W-1:0] s_enq_more,
    input wire [`CTC_REFUSED_CNT_W-1:0] s_enq_named_more,
    input wire                      s_enq_l1id_na,

    // Slot given back by a demoted event
    output wire                      o_demote,
    output wire [`CTC_SLOT_ID_W-1:0] o_demote_slot,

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

    // Status
    input  wire i_clear,
    output wire o_run_lost
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam SLOT_W = `CTC_SLOT_ID_W;
  localparam WIN_MAX = `CTC_WIN_MAX;
  localparam L1ID_W = `CTC_L1ID_W;
  localparam BCID_W = `CTC_BCID_W;
  localparam EVF_W = `CTC_EVF_W;
  localparam COUNT_W = `CTC_RUN_CNT_W;
  localparam MORE_W = `CTC_REFUSED_CNT_W;

  localparam DESC_DEPTH = `CTC_DESC_DEPTH;
  localparam DESC_SINGLE = `CTC_DESC_SINGLE;
  localparam DESC_ADDR_W = 7;
  localparam DESC_COUNT_W = DESC_ADDR_W + 1;

  // ---------------------------------------------------------------------------
  // Entry layout
  // ---------------------------------------------------------------------------
  // A run entry holds its L1A count in the payload; a slotted entry holds
  // its window length, kept-record masks and slot there instead. Bit 0
  // marks a run entry. The count of L1As that keep their L1ID sits above
  // the frame bit.
  localparam D_L1ID_LSB = 1;
  localparam D_BCID_LSB = D_L1ID_LSB + L1ID_W;
  localparam D_FLAGS_LSB = D_BCID_LSB + BCID_W;
  localparam D_PAYLOAD_LSB = D_FLAGS_LSB + EVF_W;
  localparam D_FRAME = D_PAYLOAD_LSB + COUNT_W;
  localparam D_NAMED_LSB = D_FRAME + 1;
  localparam DESC_W = D_NAMED_LSB + COUNT_W;

  localparam P_LEN_LSB = 0;
  localparam P_KEEP_LSB = 3;
  localparam P_XONLY_LSB = P_KEEP_LSB + WIN_MAX;
  localparam P_SLOT_LSB = P_XONLY_LSB + WIN_MAX;
  localparam P_USED = P_SLOT_LSB + SLOT_W;

  localparam [DESC_COUNT_W-1:0] DESC_FULL = DESC_DEPTH;
  localparam [DESC_COUNT_W-1:0] DESC_LAST_FREE = DESC_DEPTH - 1;
  localparam [DESC_COUNT_W-1:0] DESC_RUNS_FROM = DESC_SINGLE;
  localparam [COUNT_W-1:0] ONE_EVENT = {{(COUNT_W - 1) {1'b0}}, 1'b1};
  localparam [COUNT_W-1:0] NO_EVENTS = {COUNT_W{1'b0}};
  localparam [COUNT_W-1:0] FULL_RUN = {COUNT_W{1'b1}};
  localparam [EVF_W-1:0] L1ID_NA_FLAG = {1'b1, {(EVF_W - 1) {1'b0}}};
  localparam [EVF_W-1:0] BCID_NA_FLAG = {{(EVF_W - 1 - `CTC_EVF_BCID_NA) {1'b0}}, 1'b1,
                                         {`CTC_EVF_BCID_NA{1'b0}}};

  // ---------------------------------------------------------------------------
  // Enqueue stage
  // ---------------------------------------------------------------------------
  // The queue decisions run one cycle after the last record, from registers,
  // so the matcher handshake stays out of the run logic.
  reg               enq_valid_reg;
  reg               enq_busy_reg;
  reg               enq_frame_reg;
  reg               enq_lost_reg;
  reg [ SLOT_W-1:0] enq_slot_reg;
  reg [ L1ID_W-1:0] enq_l1id_reg;
  reg [ BCID_W-1:0] enq_bcid_reg;
  reg               enq_bcid_na_reg;
  reg [        4:0] enq_flags_reg;
  reg [WIN_MAX-1:0] enq_keep_reg;
  reg [WIN_MAX-1:0] enq_xonly_reg;
  reg [        2:0] enq_len_reg;
  reg [ MORE_W-1:0] enq_more_reg;
  reg [ MORE_W-1:0] enq_named_more_reg;
  reg               enq_l1id_na_reg;

  // A push brings one L1A and the count after it, so it never brings none
  wire [COUNT_W-1:0] enq_count;
  wire [COUNT_W-1:0] enq_named;

  assign enq_count = {{(COUNT_W - MORE_W) {1'b0}}, enq_more_reg} + ONE_EVENT;
  assign enq_named = {{(COUNT_W - MORE_W) {1'b0}}, enq_named_more_reg} + ONE_EVENT;

  always @(posedge clk) begin
    if (!rst_n) begin
      enq_valid_reg <= 1'b0;
    end else begin
      enq_valid_reg <= s_enq_valid;
    end
  end

  always @(posedge clk) begin
    if (s_enq_valid) begin
      enq_busy_reg    <= s_enq_busy;
      enq_frame_reg   <= s_enq_frame;
      enq_lost_reg    <= s_enq_lost;
      enq_slot_reg    <= s_enq_slot;
      enq_l1id_reg    <= s_enq_l1id;
      enq_bcid_reg    <= s_enq_bcid_na ? {BCID_W{1'b0}} : s_enq_bcid;
      enq_bcid_na_reg <= s_enq_bcid_na;
      enq_flags_reg   <= s_enq_flags;
      enq_keep_reg    <= s_enq_keep;
      enq_xonly_reg   <= s_enq_xing_only;
      enq_len_reg     <= s_enq_len;
      enq_more_reg       <= s_enq_more;
      enq_named_more_reg <= s_enq_named_more;
      enq_l1id_na_reg <= s_enq_l1id_na;
    end
  end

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
  reg  [     COUNT_W-1:0] tail_named_reg;
  reg                     run_lost_reg;

  wire                    demote;
  wire                    event_busy;
  wire                    queue_high;
  wire                    queue_full;
  wire                    tail_joinable;
  wire                    push_single;
  wire                    push_run;
  wire                    join_run;
  wire                    desc_push;
  wire [       EVF_W-1:0] single_flags;
  wire [       EVF_W-1:0] busy_flags;
  wire [       EVF_W-1:0] join_flags;
  wire [     COUNT_W-1:0] single_payload;
  wire [     COUNT_W-1:0] single_named;
  wire [     COUNT_W-1:0] tail_sum;
  wire                    tail_room;
  wire [     COUNT_W-1:0] join_count;
  wire [     COUNT_W-1:0] join_named;
  wire                    join_without_l1id;
  wire [      DESC_W-1:0] single_entry;
  wire [      DESC_W-1:0] run_entry;
  wire [      DESC_W-1:0] join_entry;
  wire                    desc_we;
  wire [ DESC_ADDR_W-1:0] desc_waddr;
  wire [      DESC_W-1:0] desc_wdata;
  wire                    desc_pop;
  wire                    desc_leave;

  // A slotted event that would take one of the last two entries is sent as a
  // busy event instead and gives its slot back. This keeps the tail a busy
  // entry whenever the queue is full, so a busy L1A can always join it. A
  // frame never gets that far, because at most 111 requests wait ahead of it.
  assign demote = enq_valid_reg & ~enq_busy_reg & ~enq_frame_reg &
      (desc_count_reg >= DESC_LAST_FREE);

  assign event_busy = enq_busy_reg | demote;
  assign queue_high = desc_count_reg >= DESC_RUNS_FROM;
  assign queue_full = desc_count_reg == DESC_FULL;
  // A refused run brings all its L1As at once, so room is judged on the sum.
  // A push brings at most 2^16 L1As, so the sum overflows only with the
  // tail's upper half all ones and a carry out of its lower half, which
  // keeps the long carry off the push decision. That carry is looked ahead
  // over groups of four bits rather than rippled through all sixteen.
  localparam GROUP_W = 4;
  localparam GROUPS = MORE_W / GROUP_W;

  wire              tail_high;
  wire              tail_carry;
  wire [GROUPS-1:0] group_carry;
  wire [GROUPS-1:0] group_pass;
  wire [  GROUPS:0] low_carry;

  genvar group;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_carry
      wire [GROUP_W:0] group_sum = {1'b0, tail_count_reg[GROUP_W*group+:GROUP_W]} +
          {1'b0, enq_more_reg[GROUP_W*group+:GROUP_W]};

      assign group_carry[group] = group_sum[GROUP_W];
      assign group_pass[group]  = &group_sum[GROUP_W-1:0];
      assign low_carry[group+1] = group_carry[group] | (group_pass[group] & low_carry[group]);
    end
  endgenerate

  assign low_carry[0] = 1'b1;
  assign {tail_carry, tail_sum} = {1'b0, tail_count_reg} + {1'b0, enq_count};
  assign tail_high = &tail_count_reg[COUNT_W-1:MORE_W];
  assign tail_room = ~(tail_high & low_carry[GROUPS]);
  assign tail_joinable = tail_run_reg & ~tail_flags_reg[`CTC_EVF_L1ID_NA] &
      (enq_l1id_reg == tail_next_reg) & tail_room;

  assign push_single = enq_valid_reg & (~event_busy | ~queue_high);
  assign join_run = enq_valid_reg & event_busy & queue_high & (tail_joinable | queue_full);
  assign push_run = enq_valid_reg & event_busy & queue_high & ~tail_joinable & ~queue_full;
  assign desc_push = push_single | push_run;

  // Frame flags: LOST in place of BUSY, and BCID_NA always 0
  assign busy_flags = {enq_l1id_na_reg, 1'b1, enq_bcid_na_reg, 5'b00000};
  assign single_flags = enq_frame_reg ? {1'b0, enq_lost_reg, 1'b0, enq_flags_reg} :
      (event_busy ? busy_flags : {2'b00, enq_bcid_na_reg, enq_flags_reg});
  assign single_payload = event_busy ? enq_count :
      {{(COUNT_W - P_USED) {1'b0}}, enq_slot_reg, enq_xonly_reg, enq_keep_reg, enq_len_reg};
  assign single_named = event_busy ? enq_named : ONE_EVENT;

  assign single_entry = {
    single_named, enq_frame_reg, single_payload, single_flags, enq_bcid_reg, enq_l1id_reg, 1'b0
  };
  assign run_entry = {
    enq_named, 1'b0, enq_count, busy_flags, enq_bcid_reg, enq_l1id_reg, 1'b1
  };
  assign join_entry = {
    join_named, 1'b0, join_count, join_flags, tail_bcid_reg, tail_l1id_reg, 1'b1
  };

  // A busy L1A that joins a full queue's tail run out of sequence would take
  // the run's L1IDs away. The run keeps the count of L1As that hold theirs,
  // and the joining L1A and every later one go out without an L1ID. A run
  // holds at most 2^32 - 1 L1As, and those beyond that yield no event.
  // The count saturates on the sum's own carry, which is the room check
  // inverted, so that the room check drives no data mux.
  assign join_without_l1id = tail_joinable ? enq_l1id_na_reg : (tail_count_reg != FULL_RUN);
  assign join_flags = tail_flags_reg | (join_without_l1id ? L1ID_NA_FLAG : {EVF_W{1'b0}});
  assign join_count = tail_carry ? FULL_RUN : tail_sum;
  assign join_named = tail_joinable ? tail_count_reg + enq_named : tail_named_reg;

  // The counts step from values worked out ahead of the push decision
  wire [DESC_COUNT_W-1:0] desc_count_up;
  wire [DESC_COUNT_W-1:0] desc_count_down;

  assign desc_count_up   = desc_leave ? desc_count_reg : desc_count_reg + 1'b1;
  assign desc_count_down = desc_leave ? desc_count_reg - 1'b1 : desc_count_reg;

  // A join rewrites the tail entry in place. The address takes the join
  // without the enqueue valid, which matters only when nothing is written,
  // so that its select is not the join's own heavily loaded net.
  wire join_place;

  assign join_place = event_busy & queue_high & (tail_joinable | queue_full);
  assign desc_we = rst_n & (desc_push | join_run);
  assign desc_waddr = join_place ? desc_wr_ptr_reg - 1'b1 : desc_wr_ptr_reg;
  assign desc_wdata = join_run ? join_entry : (push_run ? run_entry : single_entry);

  always @(posedge clk) begin
    if (!rst_n) begin
      desc_count_reg  <= {DESC_COUNT_W{1'b0}};
      desc_wr_ptr_reg <= {DESC_ADDR_W{1'b0}};
      tail_run_reg    <= 1'b0;
    end else begin
      desc_count_reg <= desc_push ? desc_count_up : desc_count_down;
      if (desc_push) begin
        desc_wr_ptr_reg <= desc_wr_ptr_reg + 1'b1;
        tail_run_reg    <= push_run;
      end
    end
  end

  always @(posedge clk) begin
    if (push_run) begin
      tail_l1id_reg  <= enq_l1id_reg;
      tail_next_reg  <= enq_l1id_reg + enq_count[L1ID_W-1:0];
      tail_bcid_reg  <= enq_bcid_reg;
      tail_flags_reg <= busy_flags;
      tail_count_reg <= enq_count;
      tail_named_reg <= enq_named;
    end else if (join_run) begin
      tail_next_reg  <= tail_next_reg + enq_count[L1ID_W-1:0];
      tail_flags_reg <= join_flags;
      tail_count_reg <= join_count;
      tail_named_reg <= join_named;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      run_lost_reg <= 1'b0;
    end else if (join_run & ~tail_joinable) begin
      run_lost_reg <= 1'b1;
    end else if (i_clear) begin
      run_lost_reg <= 1'b0;
    end
  end

  assign o_demote      = demote;
  assign o_demote_slot = enq_slot_reg;
  assign o_run_lost    = run_lost_reg;

  // ---------------------------------------------------------------------------
  // Queue and output stage
  // ---------------------------------------------------------------------------
  // The register file output is the packer's descriptor. It is read again
  // only once the packer has taken it, so it holds in between. A run with
  // L1As both with and without their L1IDs is offered in two parts, the
  // named L1As first, and its entry leaves with the second take.
  reg  [DESC_COUNT_W-1:0] ram_count_reg;
  reg  [ DESC_ADDR_W-1:0] desc_rd_ptr_reg;
  reg                     out_valid_reg;
  reg                     out_rest_reg;
  reg  [     COUNT_W-1:0] rest_payload_reg;
  reg  [     COUNT_W-1:0] rest_named_reg;
  reg  [      L1ID_W-1:0] rest_first_reg;
  wire [     COUNT_W-1:0] rest_count;
  wire [      L1ID_W-1:0] rest_l1id;

  wire                    desc_re;
  wire [      DESC_W-1:0] desc_rdata;
  wire [     COUNT_W-1:0] out_payload;
  wire [     COUNT_W-1:0] out_named;
  wire [       EVF_W-1:0] out_flags;
  wire                    out_frame;
  wire                    out_busy;
  wire                    out_split;
  wire                    out_nameless;
  wire [     COUNT_W-1:0] out_count;

  assign out_payload  = desc_rdata[D_PAYLOAD_LSB+:COUNT_W];
  assign out_named    = desc_rdata[D_NAMED_LSB+:COUNT_W];
  assign out_flags    = desc_rdata[D_FLAGS_LSB+:EVF_W];
  assign out_frame    = desc_rdata[D_FRAME];
  assign out_busy     = out_flags[`CTC_EVF_BUSY] & ~out_frame;
  assign out_split    = out_busy & out_flags[`CTC_EVF_L1ID_NA] & (out_named != NO_EVENTS);
  assign out_nameless = out_rest_reg | (out_busy & out_flags[`CTC_EVF_L1ID_NA] & ~out_split);

  wire [DESC_COUNT_W-1:0] ram_count_up;
  wire [DESC_COUNT_W-1:0] ram_count_down;

  assign ram_count_up   = desc_re ? ram_count_reg : ram_count_reg + 1'b1;
  assign ram_count_down = desc_re ? ram_count_reg - 1'b1 : ram_count_reg;

  assign desc_pop   = out_valid_reg & m_desc_ready & rst_n;
  assign desc_leave = desc_pop & ~(out_split & ~out_rest_reg);
  assign desc_re    = rst_n & (~out_valid_reg | desc_leave) &
      (ram_count_reg != {DESC_COUNT_W{1'b0}});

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
      out_rest_reg    <= 1'b0;
    end else begin
      ram_count_reg <= desc_push ? ram_count_up : ram_count_down;
      if (desc_re) desc_rd_ptr_reg <= desc_rd_ptr_reg + 1'b1;
      if (desc_re) begin
        out_valid_reg <= 1'b1;
      end else if (desc_leave) begin
        out_valid_reg <= 1'b0;
      end
      if (desc_leave) begin
        out_rest_reg <= 1'b0;
      end else if (desc_pop) begin
        out_rest_reg <= 1'b1;
      end
    end
  end

  // The fields of a split run are held from its first take, so the rest is
  // worked out from flops rather than from the register file's output
  always @(posedge clk) begin
    if (desc_pop & ~desc_leave) begin
      rest_payload_reg <= out_payload;
      rest_named_reg   <= out_named;
      rest_first_reg   <= desc_rdata[D_L1ID_LSB+:L1ID_W];
    end
  end

  assign rest_count = rest_payload_reg - rest_named_reg;
  assign rest_l1id  = rest_first_reg + rest_named_reg[L1ID_W-1:0];

  // Named part, then the rest with L1ID_NA and no BCID
  assign out_count = out_rest_reg ? rest_count : (out_split ? out_named : out_payload);

  // Bit 6 of a frame's flags is LOST, never BUSY
  assign m_desc_valid     = out_valid_reg & rst_n;
  assign m_desc_l1id      = out_rest_reg ? rest_l1id : desc_rdata[D_L1ID_LSB+:L1ID_W];
  assign m_desc_bcid      = out_rest_reg ? {BCID_W{1'b0}} : desc_rdata[D_BCID_LSB+:BCID_W];
  assign m_desc_flags     = out_nameless ?
      (out_flags | L1ID_NA_FLAG | (out_rest_reg ? BCID_NA_FLAG : {EVF_W{1'b0}})) :
      (out_flags & ~(out_busy ? L1ID_NA_FLAG : {EVF_W{1'b0}}));
  assign m_desc_len       = out_busy ? 3'd0 : out_payload[P_LEN_LSB+:3];
  assign m_desc_keep      = out_busy ? {WIN_MAX{1'b0}} : out_payload[P_KEEP_LSB+:WIN_MAX];
  assign m_desc_xing_only = out_busy ? {WIN_MAX{1'b0}} : out_payload[P_XONLY_LSB+:WIN_MAX];
  assign m_desc_slot      = out_busy ? {SLOT_W{1'b0}} : out_payload[P_SLOT_LSB+:SLOT_W];
  assign m_desc_count     = out_busy ? out_count : ONE_EVENT;
  assign m_desc_frame     = out_frame;

endmodule

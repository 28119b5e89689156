// =============================================================================
// ctc_derand_refused.v : refused requests and refused runs
// =============================================================================
`include "ctc_defs.vh"

module ctc_derand_refused (
    input wire clk,
    input wire rst_n,

    // Time base
    input wire [`CTC_PHASE_W-1:0] i_phase,

    // Arrival lanes, refused ones marked
    input wire [                 2:0] s_lane_refused,
    input wire [                 2:0] s_lane_admitted,
    input wire [                 2:0] s_lane_frame,
    input wire [                 2:0] s_lane_r3,
    input wire [                 2:0] s_lane_pair,
    input wire [                 2:0] s_lane_overdue,
    input wire [   `CTC_L1ID_W*3-1:0] s_lane_id,
    input wire                        s_r3_floss,
    input wire [`CTC_PEND_ADDR_W-1:0] s_tag_base,
    input wire [                 2:0] i_lane_open,

    // Oldest and second oldest undecided refused requests
    output wire                        o_head_valid,
    output wire [`CTC_PEND_ADDR_W-1:0] o_head_tag,
    output wire                        o_head_frame,
    output wire                        o_head_r3,
    output wire                        o_head_pair,
    output wire                        o_head_due,
    output wire                        o_head_floss,
    output wire [     `CTC_L1ID_W-1:0] o_head_id,
    output wire                        o_second_floss,
    input  wire [                 1:0] i_decided,

    // Refused L1A decided, with its place among the admitted requests
    input wire                        s_run_valid,
    input wire [`CTC_PEND_ADDR_W-1:0] s_run_tag,
    input wire [     `CTC_L1ID_W-1:0] s_run_l1id,

    // Oldest run, ready once every admitted request ahead of it has left
    input  wire [`CTC_PEND_ADDR_W-1:0] i_pend_rd,
    output wire                        o_run_ready,
    output wire [     `CTC_L1ID_W-1:0] o_run_l1id,
    output wire [`CTC_REFUSED_CNT_W-1:0] o_run_more,
    output wire [`CTC_REFUSED_CNT_W-1:0] o_run_named_more,
    output wire                        o_run_l1id_na,

    // Status
    input  wire i_clear,
    output wire o_run_lost
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam L1ID_W = `CTC_L1ID_W;
  localparam TAG_W = `CTC_PEND_ADDR_W;
  localparam RUN_W = `CTC_REFUSED_CNT_W;

  localparam REF_DEPTH = `CTC_REFUSED_DEPTH;
  localparam REF_ADDR_W = 4;
  localparam REF_COUNT_W = REF_ADDR_W + 1;
  localparam [REF_DEPTH-1:0] ONE_REF = {{(REF_DEPTH - 1) {1'b0}}, 1'b1};
  localparam [REF_ADDR_W:0] REF_SPAN = REF_DEPTH;

  localparam RUNQ_DEPTH = `CTC_RUNQ_DEPTH;
  localparam RUNQ_ADDR_W = 5;
  localparam RUNQ_COUNT_W = RUNQ_ADDR_W + 1;
  localparam FOLLOW_W = 4;
  localparam [FOLLOW_W-1:0] FOLLOW_LIMIT = `CTC_RUNQ_FOLLOW;
  localparam [RUN_W-1:0] ONE_MORE = {{(RUN_W - 1) {1'b0}}, 1'b1};
  localparam [RUN_W-1:0] NO_MORE = {RUN_W{1'b0}};
  localparam [RUN_W-1:0] FULL_RUN = {RUN_W{1'b1}};

  // ---------------------------------------------------------------------------
  // Undecided refused requests
  // ---------------------------------------------------------------------------
  // Refused lanes are the last of their cycle, so lane k goes k - a places
  // after the write pointer, a being the number of admitted lanes. Each
  // entry is tagged with the request queue's write pointer after those
  // admitted lanes, which is where it falls among the admitted requests.
  // Decisions keep pace with arrivals unless nearly every crossing is cut
  // to one cycle. A refused request that finds the queue full is dropped
  // and sets RUN_LOST, so that no later request takes its outcome.
  reg  [     L1ID_W-1:0] ref_id_mem     [0:REF_DEPTH-1];
  reg  [      TAG_W-1:0] ref_tag_mem    [0:REF_DEPTH-1];
  reg  [  REF_DEPTH-1:0] ref_frame_reg;
  reg  [  REF_DEPTH-1:0] ref_r3_reg;
  reg  [  REF_DEPTH-1:0] ref_pair_reg;
  reg  [  REF_DEPTH-1:0] ref_floss_reg;
  reg  [  REF_DEPTH-1:0] ref_due_reg;
  reg  [ REF_ADDR_W-1:0] ref_wr_ptr_reg;
  reg  [ REF_ADDR_W-1:0] ref_rd_ptr_reg;
  reg  [REF_COUNT_W-1:0] ref_count_reg;

  wire [            1:0] admitted_count;
  wire [            1:0] refused_count;
  wire [REF_COUNT_W-1:0] ref_room;
  wire [            2:0] lane_kept;
  wire                   ref_drop;
  wire [      TAG_W-1:0] tag;
  wire [  REF_DEPTH-1:0] ref_wr_place;
  wire [  REF_DEPTH-1:0] lane_place     [0:2];
  wire [  REF_DEPTH-1:0] arrive_place;
  wire [  REF_DEPTH-1:0] overdue_place;
  wire                   crossing_start;
  wire                   l1a_phase;
  wire                   frame_phase;
  wire [  REF_DEPTH-1:0] phase_due;

  assign admitted_count = {1'b0, s_lane_admitted[0]} + {1'b0, s_lane_admitted[1]} +
      {1'b0, s_lane_admitted[2]};
  assign ref_room = REF_SPAN - ref_count_reg;
  assign refused_count = {1'b0, lane_kept[0]} + {1'b0, lane_kept[1]} + {1'b0, lane_kept[2]};
  assign ref_drop = |(s_lane_refused & ~lane_kept);
  assign tag = s_tag_base + {{(TAG_W - 2) {1'b0}}, admitted_count};
  assign ref_wr_place = ONE_REF << ref_wr_ptr_reg;

  genvar lane;
  generate
    for (lane = 0; lane < 3; lane = lane + 1) begin : g_lane
      wire [1:0] offset = lane[1:0] - admitted_count;
      wire [REF_DEPTH-1:0] rotated = (ref_wr_place << offset) |
          (ref_wr_place >> (REF_SPAN - {{(REF_ADDR_W - 1) {1'b0}}, offset}));
      assign lane_kept[lane] = s_lane_refused[lane] &
          ({{(REF_COUNT_W - 2) {1'b0}}, offset} < ref_room);
      assign lane_place[lane] = lane_kept[lane] ? rotated : {REF_DEPTH{1'b0}};
    end
  endgenerate

  assign arrive_place = lane_place[0] | lane_place[1] | lane_place[2];
  assign overdue_place = (s_lane_overdue[0] ? lane_place[0] : {REF_DEPTH{1'b0}}) |
      (s_lane_overdue[1] ? lane_place[1] : {REF_DEPTH{1'b0}}) |
      (s_lane_overdue[2] ? lane_place[2] : {REF_DEPTH{1'b0}});

  // Due marks, as in the request queue
  assign crossing_start = (i_phase == {`CTC_PHASE_W{1'b0}});
  assign l1a_phase = (i_phase == `CTC_L1A_PHASE);
  assign frame_phase = (i_phase == `CTC_FRAME_PHASE);
  assign phase_due = (ref_frame_reg & {REF_DEPTH{frame_phase}}) |
      (~ref_frame_reg & {REF_DEPTH{l1a_phase}});

  integer entry;

  always @(posedge clk) begin
    for (entry = 0; entry < REF_DEPTH; entry = entry + 1) begin
      if (lane_place[0][entry]) ref_id_mem[entry] <= s_lane_id[0+:L1ID_W];
      if (lane_place[1][entry]) ref_id_mem[entry] <= s_lane_id[L1ID_W+:L1ID_W];
      if (lane_place[2][entry]) ref_id_mem[entry] <= s_lane_id[2*L1ID_W+:L1ID_W];
      if (arrive_place[entry]) ref_tag_mem[entry] <= tag;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ref_frame_reg      <= {REF_DEPTH{1'b0}};
      ref_r3_reg         <= {REF_DEPTH{1'b0}};
      ref_pair_reg       <= {REF_DEPTH{1'b0}};
      ref_floss_reg      <= {REF_DEPTH{1'b0}};
      ref_due_reg        <= {REF_DEPTH{1'b0}};
      ref_wr_ptr_reg     <= {REF_ADDR_W{1'b0}};
      ref_rd_ptr_reg     <= {REF_ADDR_W{1'b0}};
      ref_count_reg      <= {REF_COUNT_W{1'b0}};
    end else begin
      for (entry = 0; entry < REF_DEPTH; entry = entry + 1) begin
        if (lane_place[0][entry]) begin
          ref_frame_reg[entry] <= s_lane_frame[0];
          ref_r3_reg[entry]    <= s_lane_r3[0];
          ref_pair_reg[entry]  <= s_lane_pair[0];
          ref_floss_reg[entry] <= s_lane_r3[0] & s_r3_floss;
        end
        if (lane_place[1][entry]) begin
          ref_frame_reg[entry] <= s_lane_frame[1];
          ref_r3_reg[entry]    <= s_lane_r3[1];
          ref_pair_reg[entry]  <= s_lane_pair[1];
          ref_floss_reg[entry] <= s_lane_r3[1] & s_r3_floss;
        end
        if (lane_place[2][entry]) begin
          ref_frame_reg[entry] <= s_lane_frame[2];
          ref_r3_reg[entry]    <= s_lane_r3[2];
          ref_pair_reg[entry]  <= s_lane_pair[2];
          ref_floss_reg[entry] <= s_lane_r3[2] & s_r3_floss;
        end
      end
      ref_due_reg <= ((ref_due_reg | {REF_DEPTH{crossing_start}} | phase_due) & ~arrive_place) |
          overdue_place;
      ref_wr_ptr_reg <= ref_wr_ptr_reg + {{(REF_ADDR_W - 2) {1'b0}}, refused_count};
      ref_rd_ptr_reg <= ref_rd_ptr_reg + {{(REF_ADDR_W - 2) {1'b0}}, i_decided};
      ref_count_reg <= ref_count_reg + {{(REF_COUNT_W - 2) {1'b0}}, refused_count} -
          {{(REF_COUNT_W - 2) {1'b0}}, i_decided};
    end
  end

  // ---------------------------------------------------------------------------
  // Head entries
  // ---------------------------------------------------------------------------
  // The oldest entry, and the floss bit of the one after it, are held in
  // registers so that the decisions read no 16-entry mux. Each cycle they
  // load the entries that the queue holds at the next read pointer in the
  // next cycle. Up to two requests are decided in a cycle, so the next head
  // lies zero to two places on and the next second one to three.
  //
  // A place at or past the write pointer can only take an arrival of this
  // cycle. Refused lanes follow the lanes with room in the matcher's queue,
  // and a place within four of the read pointer always has room here, so
  // its lane and tag come from registers alone and the arrival valids stay
  // off these loads. A place that takes no arrival is empty and its value
  // does not matter.
  localparam PEEK = 4;

  reg  [     L1ID_W-1:0] head_id_reg;
  reg  [      TAG_W-1:0] head_tag_reg;
  reg                    head_frame_reg;
  reg                    head_r3_reg;
  reg                    head_pair_reg;
  reg                    head_floss_reg;
  reg                    head_due_reg;
  reg                    second_floss_reg;

  wire [            1:0] open_lanes;
  wire [      TAG_W-1:0] refused_tag;
  wire [ REF_ADDR_W-1:0] peek_ptr       [0:PEEK-1];
  wire [     L1ID_W-1:0] peek_id        [0:PEEK-2];
  wire [      TAG_W-1:0] peek_tag       [0:PEEK-2];
  wire [       PEEK-2:0] peek_frame;
  wire [       PEEK-2:0] peek_r3;
  wire [       PEEK-2:0] peek_pair;
  wire [       PEEK-2:0] peek_due;
  wire [       PEEK-1:0] peek_floss;
  wire [            1:0] second_pick;

  assign open_lanes = {1'b0, i_lane_open[0]} + {1'b0, i_lane_open[1]} + {1'b0, i_lane_open[2]};
  assign refused_tag = s_tag_base + {{(TAG_W - 2) {1'b0}}, open_lanes};

  genvar peek;
  generate
    for (peek = 0; peek < PEEK; peek = peek + 1) begin : g_peek
      localparam [REF_ADDR_W-1:0] STEP = peek;
      localparam [REF_COUNT_W-1:0] REACH = peek;

      wire [REF_COUNT_W-1:0] lane_index;
      wire                   arriving;
      wire                   from_lane0;
      wire                   from_lane1;
      wire                   held_floss;

      assign peek_ptr[peek] = ref_rd_ptr_reg + STEP;
      assign lane_index = {{(REF_COUNT_W - 2) {1'b0}}, open_lanes} + REACH - ref_count_reg;
      assign arriving = ref_count_reg <= REACH;
      assign from_lane0 = lane_index == {REF_COUNT_W{1'b0}};
      assign from_lane1 = lane_index == {{(REF_COUNT_W - 1) {1'b0}}, 1'b1};

      // The head registers stand in for the entry at the read pointer
      assign held_floss = (peek == 0) ? head_floss_reg : ref_floss_reg[peek_ptr[peek]];
      assign peek_floss[peek] = ~arriving ? held_floss :
          from_lane0 ? s_lane_r3[0] & s_r3_floss :
          from_lane1 ? s_lane_r3[1] & s_r3_floss : s_lane_r3[2] & s_r3_floss;

      if (peek < PEEK - 1) begin : g_whole
        wire [L1ID_W-1:0] held_id;
        wire [ TAG_W-1:0] held_tag;
        wire              held_frame;
        wire              held_r3;
        wire              held_pair;
        wire              held_due;

        if (peek == 0) begin : g_held
          assign held_id    = head_id_reg;
          assign held_tag   = head_tag_reg;
          assign held_frame = head_frame_reg;
          assign held_r3    = head_r3_reg;
          assign held_pair  = head_pair_reg;
          assign held_due   = head_due_reg;
        end else begin : g_stored
          assign held_id    = ref_id_mem[peek_ptr[peek]];
          assign held_tag   = ref_tag_mem[peek_ptr[peek]];
          assign held_frame = ref_frame_reg[peek_ptr[peek]];
          assign held_r3    = ref_r3_reg[peek_ptr[peek]];
          assign held_pair  = ref_pair_reg[peek_ptr[peek]];
          assign held_due   = ref_due_reg[peek_ptr[peek]];
        end

        assign peek_id[peek] = ~arriving ? held_id :
            from_lane0 ? s_lane_id[0+:L1ID_W] :
            from_lane1 ? s_lane_id[L1ID_W+:L1ID_W] : s_lane_id[2*L1ID_W+:L1ID_W];
        assign peek_tag[peek] = arriving ? refused_tag : held_tag;
        assign peek_frame[peek] = ~arriving ? held_frame :
            from_lane0 ? s_lane_frame[0] : from_lane1 ? s_lane_frame[1] : s_lane_frame[2];
        assign peek_r3[peek] = ~arriving ? held_r3 :
            from_lane0 ? s_lane_r3[0] : from_lane1 ? s_lane_r3[1] : s_lane_r3[2];
        assign peek_pair[peek] = ~arriving ? held_pair :
            from_lane0 ? s_lane_pair[0] : from_lane1 ? s_lane_pair[1] : s_lane_pair[2];
        assign peek_due[peek] = ~arriving ?
            (held_due | crossing_start | (held_frame ? frame_phase : l1a_phase)) :
            from_lane0 ? s_lane_overdue[0] :
            from_lane1 ? s_lane_overdue[1] : s_lane_overdue[2];
      end
    end
  endgenerate

  assign second_pick = i_decided + 2'd1;

  // At most two are decided in a cycle, so a count of 3 takes entry 2
  // rather than reading past the end of the peek entries
  always @(posedge clk) begin
    head_id_reg  <= i_decided[1] ? peek_id[2] : peek_id[{1'b0, i_decided[0]}];
    head_tag_reg <= i_decided[1] ? peek_tag[2] : peek_tag[{1'b0, i_decided[0]}];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      head_frame_reg   <= 1'b0;
      head_r3_reg      <= 1'b0;
      head_pair_reg    <= 1'b0;
      head_floss_reg   <= 1'b0;
      head_due_reg     <= 1'b0;
      second_floss_reg <= 1'b0;
    end else begin
      head_frame_reg   <= i_decided[1] ? peek_frame[2] : peek_frame[{1'b0, i_decided[0]}];
      head_r3_reg      <= i_decided[1] ? peek_r3[2] : peek_r3[{1'b0, i_decided[0]}];
      head_pair_reg    <= i_decided[1] ? peek_pair[2] : peek_pair[{1'b0, i_decided[0]}];
      head_floss_reg   <= peek_floss[i_decided];
      head_due_reg     <= i_decided[1] ? peek_due[2] : peek_due[{1'b0, i_decided[0]}];
      second_floss_reg <= peek_floss[second_pick];
    end
  end

  assign o_head_valid   = ref_count_reg != {REF_COUNT_W{1'b0}};
  assign o_head_tag     = head_tag_reg;
  assign o_head_frame   = head_frame_reg;
  assign o_head_r3      = head_r3_reg;
  assign o_head_pair    = head_pair_reg;
  assign o_head_due     = head_due_reg | crossing_start;
  assign o_head_floss   = head_floss_reg;
  assign o_head_id      = head_id_reg;
  assign o_second_floss = second_floss_reg;

  // ---------------------------------------------------------------------------
  // Refused runs
  // ---------------------------------------------------------------------------
  // A run is anchored at the tag of its L1As and leaves once the request
  // queue's read pointer reaches that tag, before the admitted request
  // there takes a record. Runs at one anchor after the first are follow-on
  // runs, and at most 15 are held. A run keeps the number of its L1As after
  // the first, and likewise for those that keep their L1ID, so that no
  // state of its counts means an empty run.
  //
  // The newest run lives in the tail registers, and its entry copies them a
  // cycle later at every cycle, so the decisions drive no enable of the
  // entries. An entry is final from the cycle after the next run opens, and
  // the oldest run is read from the tail registers while it is the only one.
  reg  [       TAG_W-1:0] run_anchor_mem  [0:RUNQ_DEPTH-1];
  reg  [      L1ID_W-1:0] run_l1id_mem    [0:RUNQ_DEPTH-1];
  reg  [       RUN_W-1:0] run_more_mem    [0:RUNQ_DEPTH-1];
  reg  [       RUN_W-1:0] run_named_mem   [0:RUNQ_DEPTH-1];
  reg  [  RUNQ_DEPTH-1:0] run_na_reg;
  reg  [  RUNQ_DEPTH-1:0] run_follow_reg;
  reg  [ RUNQ_ADDR_W-1:0] run_wr_ptr_reg;
  reg  [ RUNQ_ADDR_W-1:0] run_rd_ptr_reg;
  reg  [RUNQ_COUNT_W-1:0] run_q_count_reg;
  reg  [    FOLLOW_W-1:0] follow_count_reg;
  reg  [       TAG_W-1:0] tail_anchor_reg;
  reg  [      L1ID_W-1:0] tail_l1id_reg;
  reg  [      L1ID_W-1:0] tail_next_reg;
  reg  [       RUN_W-1:0] tail_more_reg;
  reg  [       RUN_W-1:0] tail_named_reg;
  reg                     tail_na_reg;
  reg                     run_lost_reg;

  wire                    run_q_valid;
  wire                    run_only;
  wire [       TAG_W-1:0] head_anchor;
  wire                    run_ready;
  wire                    tail_leaving;
  wire                    same_anchor;
  wire                    tail_full;
  wire                    tail_joinable;
  wire                    follow_room;
  wire                    join_named;
  wire                    join_nameless;
  wire                    open_run;
  wire                    open_follow;
  wire                    run_lost_event;
  wire [ RUNQ_ADDR_W-1:0] run_tail_ptr;
  wire [       RUN_W-1:0] more_next;
  wire [       RUN_W-1:0] named_next;

  assign run_q_valid   = run_q_count_reg != {RUNQ_COUNT_W{1'b0}};
  assign run_only      = run_q_count_reg == {{(RUNQ_COUNT_W - 1) {1'b0}}, 1'b1};
  assign head_anchor   = run_only ? tail_anchor_reg : run_anchor_mem[run_rd_ptr_reg];
  assign run_ready     = rst_n & run_q_valid & (head_anchor == i_pend_rd);
  assign tail_leaving  = run_ready & run_only;
  assign same_anchor   = run_q_valid & ~tail_leaving & (tail_anchor_reg == s_run_tag);
  assign tail_full     = tail_more_reg == FULL_RUN;
  assign tail_joinable = same_anchor & ~tail_na_reg & ~tail_full & (tail_next_reg == s_run_l1id);
  assign follow_room   = follow_count_reg != FOLLOW_LIMIT;

  // A refused L1A that cannot join its anchor's run opens a follow-on run
  // while there is room for one. Otherwise it joins the run anyway without
  // an L1ID, or yields no event when the run is full.
  assign join_named     = s_run_valid & tail_joinable;
  assign open_follow    = s_run_valid & same_anchor & ~tail_joinable & follow_room;
  assign join_nameless  = s_run_valid & same_anchor & ~tail_joinable & ~follow_room & ~tail_full;
  assign open_run       = (s_run_valid & ~same_anchor) | open_follow;
  assign run_lost_event = s_run_valid & same_anchor & ~tail_joinable & ~follow_room;

  assign run_tail_ptr = run_wr_ptr_reg - 1'b1;
  assign more_next    = tail_more_reg + ONE_MORE;
  assign named_next   = join_named ? tail_named_reg + ONE_MORE : tail_named_reg;

  always @(posedge clk) begin
    run_anchor_mem[run_tail_ptr] <= tail_anchor_reg;
    run_l1id_mem[run_tail_ptr]   <= tail_l1id_reg;
    run_more_mem[run_tail_ptr]   <= tail_more_reg;
    run_named_mem[run_tail_ptr]  <= tail_named_reg;
  end

  always @(posedge clk) begin
    if (open_run) begin
      tail_anchor_reg <= s_run_tag;
      tail_l1id_reg   <= s_run_l1id;
      tail_next_reg   <= s_run_l1id + 1'b1;
      tail_more_reg   <= NO_MORE;
      tail_named_reg  <= NO_MORE;
      tail_na_reg     <= 1'b0;
    end else if (join_named | join_nameless) begin
      tail_next_reg  <= tail_next_reg + 1'b1;
      tail_more_reg  <= more_next;
      tail_named_reg <= named_next;
      tail_na_reg    <= tail_na_reg | join_nameless;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      run_na_reg       <= {RUNQ_DEPTH{1'b0}};
      run_follow_reg   <= {RUNQ_DEPTH{1'b0}};
      run_wr_ptr_reg   <= {RUNQ_ADDR_W{1'b0}};
      run_rd_ptr_reg   <= {RUNQ_ADDR_W{1'b0}};
      run_q_count_reg  <= {RUNQ_COUNT_W{1'b0}};
      follow_count_reg <= {FOLLOW_W{1'b0}};
    end else begin
      if (open_run) begin
        run_na_reg[run_wr_ptr_reg]     <= 1'b0;
        run_follow_reg[run_wr_ptr_reg] <= open_follow;
        run_wr_ptr_reg                 <= run_wr_ptr_reg + 1'b1;
      end else if (join_nameless) begin
        run_na_reg[run_tail_ptr] <= 1'b1;
      end
      if (run_ready) run_rd_ptr_reg <= run_rd_ptr_reg + 1'b1;
      run_q_count_reg <= run_q_count_reg + {{(RUNQ_COUNT_W - 1) {1'b0}}, open_run} -
          {{(RUNQ_COUNT_W - 1) {1'b0}}, run_ready};
      follow_count_reg <= follow_count_reg + {{(FOLLOW_W - 1) {1'b0}}, open_follow} -
          {{(FOLLOW_W - 1) {1'b0}}, run_ready & run_follow_reg[run_rd_ptr_reg]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      run_lost_reg <= 1'b0;
    end else if (run_lost_event | ref_drop) begin
      run_lost_reg <= 1'b1;
    end else if (i_clear) begin
      run_lost_reg <= 1'b0;
    end
  end

  assign o_run_ready   = run_ready;
  assign o_run_l1id    = run_only ? tail_l1id_reg : run_l1id_mem[run_rd_ptr_reg];
  assign o_run_more       = run_only ? tail_more_reg : run_more_mem[run_rd_ptr_reg];
  assign o_run_named_more = run_only ? tail_named_reg : run_named_mem[run_rd_ptr_reg];
  assign o_run_l1id_na = run_na_reg[run_rd_ptr_reg];
  assign o_run_lost    = run_lost_reg;

endmodule

// ===========================================================================
// ctc_deskew_compact.v : record slot compaction in channel groups
// ===========================================================================
`include "ctc_defs.vh"

module ctc_deskew_compact #(
    parameter N_CH = 256
) (
    input wire clk,
    input wire rst_n,

    // Snapshot of the closing crossing
    input wire                        i_load,
    input wire [            N_CH-1:0] i_hit,
    input wire [`CTC_SLOT_W*N_CH-1:0] i_data,

    // Snapshot as loaded, valid in the cycle after i_load
    output wire [            N_CH-1:0] o_snap_hit,
    output wire [`CTC_FINE_W*N_CH-1:0] o_snap_fine,

    // Slots and hit count
    output wire [`CTC_REC_SLOTS*`CTC_SLOT_W-1:0] o_slots,
    output reg  [              `CTC_COUNT_W-1:0] o_count
);

  localparam SLOT_W = `CTC_SLOT_W;
  localparam SLOTS = `CTC_REC_SLOTS;
  localparam GROUP = 32;
  localparam LEVELS = 5;
  localparam GROUPS = (N_CH + GROUP - 1) / GROUP;
  localparam N_PAD = GROUPS * GROUP;
  localparam CNT_W = 6;
  localparam POS_W = 5;
  localparam GRP_CNT_W = 4;

  // -------------------------------------------------------------------------
  // Snapshot shift register, one group out per cycle
  // -------------------------------------------------------------------------
  reg  [       N_PAD-1:0] snap_hit_reg;
  reg  [SLOT_W*N_PAD-1:0] snap_data_reg;
  wire [       N_PAD-1:0] load_hit;
  wire [SLOT_W*N_PAD-1:0] load_data;

  generate
    if (N_PAD > N_CH) begin : g_pad
      assign load_hit  = {{(N_PAD - N_CH) {1'b0}}, i_hit};
      assign load_data = {{(SLOT_W * (N_PAD - N_CH)) {1'b0}}, i_data};
    end else begin : g_no_pad
      assign load_hit  = i_hit;
      assign load_data = i_data;
    end
  endgenerate

  always @(posedge clk) begin
    if (i_load) begin
      snap_hit_reg  <= load_hit;
      snap_data_reg <= load_data;
    end else begin
      snap_hit_reg  <= {{GROUP{1'b0}}, snap_hit_reg[N_PAD-1:GROUP]};
      snap_data_reg <= {{(SLOT_W * GROUP) {1'b0}}, snap_data_reg[SLOT_W*N_PAD-1:SLOT_W*GROUP]};
    end
  end

  assign o_snap_hit = snap_hit_reg[N_CH-1:0];

  genvar ch;
  generate
    for (ch = 0; ch < N_CH; ch = ch + 1) begin : g_fine
      assign o_snap_fine[`CTC_FINE_W*ch+:`CTC_FINE_W] = snap_data_reg[SLOT_W*ch+:`CTC_FINE_W];
    end
  endgenerate

  // Group sequencer
  reg [GRP_CNT_W-1:0] groups_left_reg;
  reg                 first_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      groups_left_reg <= {GRP_CNT_W{1'b0}};
      first_reg       <= 1'b0;
    end else if (i_load) begin
      groups_left_reg <= GROUPS[GRP_CNT_W-1:0];
      first_reg       <= 1'b1;
    end else if (groups_left_reg != {GRP_CNT_W{1'b0}}) begin
      groups_left_reg <= groups_left_reg - 1'b1;
      first_reg       <= 1'b0;
    end
  end

  wire                group_valid = groups_left_reg != {GRP_CNT_W{1'b0}};

  // -------------------------------------------------------------------------
  // Stage 1: empty channels below each hit
  // -------------------------------------------------------------------------
  reg     [CNT_W-1:0] scan                                               [0:GROUP-1];
  reg     [CNT_W-1:0] scan_next                                          [0:GROUP-1];
  integer             item;
  integer             level;

  // Parallel prefix count of empty channels
  always @* begin
    for (item = 0; item < GROUP; item = item + 1) begin
      scan[item] = {{(CNT_W - 1) {1'b0}}, !snap_hit_reg[item]};
    end
    for (level = 0; level < LEVELS; level = level + 1) begin
      for (item = 0; item < GROUP; item = item + 1) begin
        if (item >= (1 << level)) scan_next[item] = scan[item] + scan[item-(1<<level)];
        else scan_next[item] = scan[item];
      end
      for (item = 0; item < GROUP; item = item + 1) begin
        scan[item] = scan_next[item];
      end
    end
  end

  reg                     s1_valid_reg;
  reg                     s1_first_reg;
  reg  [       GROUP-1:0] s1_hit_reg;
  reg  [SLOT_W*GROUP-1:0] s1_data_reg;
  reg  [ POS_W*GROUP-1:0] s1_gap_reg;
  reg  [       CNT_W-1:0] s1_count_reg;
  wire [       CNT_W-1:0] group_empty = scan[GROUP-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
      s1_first_reg <= 1'b0;
    end else begin
      s1_valid_reg <= group_valid;
      s1_first_reg <= group_valid && first_reg;
    end
  end

  always @(posedge clk) begin
    s1_hit_reg <= snap_hit_reg[GROUP-1:0];
    s1_data_reg <= snap_data_reg[SLOT_W*GROUP-1:0];
    s1_count_reg <= GROUP[CNT_W-1:0] - group_empty;
    s1_gap_reg[POS_W-1:0] <= {POS_W{1'b0}};
    for (item = 1; item < GROUP; item = item + 1) begin
      s1_gap_reg[POS_W*item+:POS_W] <= scan[item-1][POS_W-1:0];
    end
  end

  // -------------------------------------------------------------------------
  // Stage 2: compaction network
  // -------------------------------------------------------------------------
  // Each hit moves down by its count of empty channels, one bit of the count
  // per level from the least significant, which never collides.
  reg [ GROUP-1:0] net_hit;
  reg [SLOT_W-1:0] net_data     [0:GROUP-1];
  reg [ POS_W-1:0] net_gap      [0:GROUP-1];
  reg [ GROUP-1:0] net_hit_next;
  reg [SLOT_W-1:0] net_data_next[0:GROUP-1];
  reg [ POS_W-1:0] net_gap_next [0:GROUP-1];

  always @* begin
    for (item = 0; item < GROUP; item = item + 1) begin
      net_hit[item]  = s1_hit_reg[item];
      net_data[item] = s1_data_reg[SLOT_W*item+:SLOT_W];
      net_gap[item]  = s1_gap_reg[POS_W*item+:POS_W];
    end
    for (level = 0; level < LEVELS; level = level + 1) begin
      for (item = 0; item < GROUP; item = item + 1) begin
        if (item + (1 << level) < GROUP && net_hit[item+(1<<level)] &&
            net_gap[item+(1<<level)][level]) begin
          net_hit_next[item]  = 1'b1;
          net_data_next[item] = net_data[item+(1<<level)];
          net_gap_next[item]  = net_gap[item+(1<<level)];
        end else begin
          net_hit_next[item]  = net_hit[item] && !net_gap[item][level];
          net_data_next[item] = net_data[item];
          net_gap_next[item]  = net_gap[item];
        end
      end
      for (item = 0; item < GROUP; item = item + 1) begin
        net_hit[item]  = net_hit_next[item];
        net_data[item] = net_data_next[item];
        net_gap[item]  = net_gap_next[item];
      end
    end
  end

  reg              s2_valid_reg;
  reg              s2_first_reg;
  reg [ GROUP-1:0] s2_hit_reg;
  reg [SLOT_W-1:0] s2_data_reg  [0:GROUP-1];
  reg [ CNT_W-1:0] s2_count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_reg <= 1'b0;
      s2_first_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid_reg;
      s2_first_reg <= s1_first_reg;
    end
  end

  always @(posedge clk) begin
    s2_hit_reg   <= net_hit;
    s2_count_reg <= s1_count_reg;
    for (item = 0; item < GROUP; item = item + 1) begin
      s2_data_reg[item] <= net_data[item];
    end
  end

  // -------------------------------------------------------------------------
  // Stage 3: placement after the slots already taken
  // -------------------------------------------------------------------------
  wire [`CTC_COUNT_W-1:0] base = s2_first_reg ? {`CTC_COUNT_W{1'b0}} : o_count;
  wire                    slots_full = base >= SLOTS[`CTC_COUNT_W-1:0];

  reg  [       SLOTS-1:0] place_hit;
  reg  [      SLOT_W-1:0] place_data                                           [0:SLOTS-1];
  reg  [       SLOTS-1:0] place_hit_next;
  reg  [      SLOT_W-1:0] place_data_next                                      [0:SLOTS-1];

  // Barrel shift of the dense list up by the base
  always @* begin
    for (item = 0; item < SLOTS; item = item + 1) begin
      // Slot index never reaches GROUP. Both arms are counted on this line.
      // verilator coverage_off
      if (item < GROUP) begin
      // verilator coverage_on
        place_hit[item]  = s2_hit_reg[item] && !slots_full;
        place_data[item] = s2_data_reg[item];
      end else begin
        place_hit[item]  = 1'b0;
        place_data[item] = {SLOT_W{1'b0}};
      end
    end
    for (level = 0; level < LEVELS; level = level + 1) begin
      for (item = 0; item < SLOTS; item = item + 1) begin
        if (base[level]) begin
          if (item >= (1 << level)) begin
            place_hit_next[item]  = place_hit[item-(1<<level)];
            place_data_next[item] = place_data[item-(1<<level)];
          end else begin
            place_hit_next[item]  = 1'b0;
            place_data_next[item] = {SLOT_W{1'b0}};
          end
        end else begin
          place_hit_next[item]  = place_hit[item];
          place_data_next[item] = place_data[item];
        end
      end
      for (item = 0; item < SLOTS; item = item + 1) begin
        place_hit[item]  = place_hit_next[item];
        place_data[item] = place_data_next[item];
      end
    end
  end

  reg [SLOT_W-1:0] slot_reg[0:SLOTS-1];

  always @(posedge clk) begin
    for (item = 0; item < SLOTS; item = item + 1) begin
      if (s2_valid_reg && place_hit[item]) begin
        slot_reg[item] <= place_data[item];
      end else if (s2_valid_reg && s2_first_reg) begin
        slot_reg[item] <= {SLOT_W{1'b0}};
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      o_count <= {`CTC_COUNT_W{1'b0}};
    end else if (s2_valid_reg) begin
      o_count <= base + {{(`CTC_COUNT_W - CNT_W) {1'b0}}, s2_count_reg};
    end
  end

  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      assign o_slots[SLOT_W*slot+:SLOT_W] = slot_reg[slot];
    end
  endgenerate

endmodule

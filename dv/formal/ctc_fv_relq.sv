// =============================================================================
// ctc_fv_relq.sv : release queue proof harness
// =============================================================================
`include "ctc_defs.vh"

module ctc_fv_relq #(
    parameter TYPES        = 5,
    parameter DELAY_W      = 4,
    parameter PAYLOAD_TYPE = 2,
    parameter PAYLOAD_W    = 35
) (
    input wire clk,

    // Free inputs of the proof
    input wire                     rst_n,
    input wire                     step,
    input wire [        TYPES-1:0] push,
    input wire [TYPES*DELAY_W-1:0] delay,
    input wire [    PAYLOAD_W-1:0] payload,
    input wire [              2:0] watch_type,
    input wire                     pick
);

  localparam TIME_W = 8;

  reg init_reg = 1'b1;

  always @(posedge clk) init_reg <= 1'b0;

  // ---------------------------------------------------------------------------
  // Crossings
  // ---------------------------------------------------------------------------
  // One step per crossing
  reg [TIME_W-1:0] now_reg;

  always @(posedge clk) begin
    if (!rst_n) now_reg <= {TIME_W{1'b0}};
    else if (step) now_reg <= now_reg + 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Unit under proof
  // ---------------------------------------------------------------------------
  wire [    TYPES-1:0] release_now;
  wire [PAYLOAD_W-1:0] release_payload;

  ctc_timing_relq #(
      .TYPES       (TYPES),
      .DELAY_W     (DELAY_W),
      .PAYLOAD_TYPE(PAYLOAD_TYPE),
      .PAYLOAD_W   (PAYLOAD_W)
  ) u_relq (
      .clk      (clk),
      .rst_n    (rst_n),
      .i_step   (step),
      .i_xing   (now_reg[DELAY_W-1:0]),
      .i_push   (push),
      .i_delay  (delay),
      .i_payload(payload),
      .o_release(release_now),
      .o_payload(release_payload)
  );

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // The watched type is free and constant, so the proof holds for each type.
  reg [2:0] watch_type_reg;

  always @(posedge clk) watch_type_reg <= watch_type;

  always @(*) begin
    if (init_reg) assume (!rst_n);
    if (!init_reg) assume (watch_type == watch_type_reg);
    assume (watch_type < TYPES);
    if (!step) assume (push == {TYPES{1'b0}});
  end

  // ---------------------------------------------------------------------------
  // Reference release crossings of the watched type
  // ---------------------------------------------------------------------------
  // r = max(t, r_prev + 1). The reference keeps r_prev + 1 counted from the
  // present crossing, which is never negative once r_prev has passed, so the
  // crossing counter needs no full width.
  reg                   pushed_now;
  reg                   released_now;
  reg     [DELAY_W-1:0] watched_delay;
  integer               type_index;

  always @(*) begin
    pushed_now    = 1'b0;
    released_now  = 1'b0;
    watched_delay = {DELAY_W{1'b0}};
    for (type_index = 0; type_index < TYPES; type_index = type_index + 1) begin
      if (watch_type == type_index) begin
        pushed_now    = push[type_index];
        released_now  = release_now[type_index];
        watched_delay = delay[type_index*DELAY_W+:DELAY_W];
      end
    end
  end

  localparam GAP_W = DELAY_W + 1;

  wire              push_watched = step && pushed_now;
  wire              release_watched = step && released_now;
  reg  [ GAP_W-1:0] gap_reg;
  wire [ GAP_W-1:0] due = ({1'b0, watched_delay} > gap_reg) ? {1'b0, watched_delay} : gap_reg;

  // Pushes and releases of the watched type
  reg  [TIME_W-1:0] pushes_reg;
  reg  [TIME_W-1:0] releases_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      gap_reg      <= {GAP_W{1'b0}};
      pushes_reg   <= {TIME_W{1'b0}};
      releases_reg <= {TIME_W{1'b0}};
    end else if (step) begin
      if (push_watched) gap_reg <= due;
      else if (gap_reg != {GAP_W{1'b0}}) gap_reg <= gap_reg - 1'b1;
      if (push_watched) pushes_reg <= pushes_reg + 1'b1;
      if (release_watched) releases_reg <= releases_reg + 1'b1;
    end
  end

  // One command of the watched type followed to its release, with the
  // crossings left until it is due
  reg                 chosen_reg;
  reg                 gone_reg;
  reg [    GAP_W-1:0] chosen_left_reg;
  reg [   TIME_W-1:0] chosen_index_reg;
  reg [PAYLOAD_W-1:0] chosen_payload_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      chosen_reg <= 1'b0;
      gone_reg   <= 1'b0;
    end else if (!chosen_reg && push_watched && pick) begin
      chosen_reg         <= 1'b1;
      gone_reg           <= due == {GAP_W{1'b0}};
      chosen_left_reg    <= due - 1'b1;
      chosen_index_reg   <= pushes_reg;
      chosen_payload_reg <= payload;
    end else if (chosen_reg && !gone_reg && step) begin
      if (chosen_left_reg == {GAP_W{1'b0}}) gone_reg <= 1'b1;
      else chosen_left_reg <= chosen_left_reg - 1'b1;
    end
  end

  wire checking = !init_reg && rst_n;
  wire [TIME_W-1:0] pushes_now = pushes_reg + {{(TIME_W - 1) {1'b0}}, push_watched};
  wire chosen_due = chosen_reg && !gone_reg && chosen_left_reg == {GAP_W{1'b0}};

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always @(*) begin
    if (checking) begin
      // Nothing released that was not pushed
      if (release_watched) assert (releases_reg != pushes_now);

      // The chosen command leaves in its own crossing, as the release with
      // its push index, with its payload
      if (chosen_due && step) begin
        assert (release_watched && releases_reg == chosen_index_reg);
        if (watch_type == PAYLOAD_TYPE) assert (release_payload == chosen_payload_reg);
      end
      if (chosen_reg && !gone_reg && !chosen_due && release_watched)
        assert (releases_reg != chosen_index_reg);

      // A command due in its own crossing leaves at once
      if (!chosen_reg && push_watched && pick && due == {GAP_W{1'b0}}) begin
        assert (release_watched && releases_reg == pushes_reg);
        if (watch_type == PAYLOAD_TYPE) assert (release_payload == payload);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Invariants that make the properties inductive
  // ---------------------------------------------------------------------------
  localparam DEPTH = `CTC_CMD_QUEUE_DEPTH;

  wire [              4:0] type_count [0:TYPES-1];
  wire [              3:0] type_rd_ptr[0:TYPES-1];
  wire [              3:0] type_wr_ptr[0:TYPES-1];
  wire [        GAP_W-1:0] type_ahead [0:TYPES-1];
  wire [DEPTH*DELAY_W-1:0] type_stamps[0:TYPES-1];

  genvar view_type;
  genvar view_entry;
  generate
    for (view_type = 0; view_type < TYPES; view_type = view_type + 1) begin : g_view
      assign type_count[view_type]  = u_relq.g_type[view_type].count_reg;
      assign type_rd_ptr[view_type] = u_relq.g_type[view_type].rd_ptr_reg;
      assign type_wr_ptr[view_type] = u_relq.g_type[view_type].wr_ptr_reg;
      assign type_ahead[view_type]  = u_relq.g_type[view_type].ahead_reg;
      for (view_entry = 0; view_entry < DEPTH; view_entry = view_entry + 1) begin : g_entry
        assign type_stamps[view_type][view_entry*DELAY_W+:DELAY_W] =
            u_relq.g_type[view_type].stamp_mem[view_entry];
      end
    end
  endgenerate

  reg [              4:0] count;
  reg [              3:0] rd_ptr;
  reg [              3:0] wr_ptr;
  reg [        GAP_W-1:0] ahead;
  reg [DEPTH*DELAY_W-1:0] stamp_bits;

  always @(*) begin
    count      = 5'd0;
    rd_ptr     = 4'd0;
    wr_ptr     = 4'd0;
    ahead      = {GAP_W{1'b0}};
    stamp_bits = {(DEPTH * DELAY_W) {1'b0}};
    for (type_index = 0; type_index < TYPES; type_index = type_index + 1) begin
      if (watch_type == type_index) begin
        count      = type_count[type_index];
        rd_ptr     = type_rd_ptr[type_index];
        wr_ptr     = type_wr_ptr[type_index];
        ahead      = type_ahead[type_index];
        stamp_bits = type_stamps[type_index];
      end
    end
  end

  function automatic [DELAY_W-1:0] stamp_at;
    input [DEPTH*DELAY_W-1:0] bits;
    input [3:0] addr;
    begin
      stamp_at = bits[addr*DELAY_W+:DELAY_W];
    end
  endfunction

  wire [TIME_W-1:0] chosen_offset = chosen_index_reg - releases_reg;
  wire [3:0] chosen_addr = rd_ptr + chosen_offset[3:0];
  wire [DELAY_W-1:0] now_xing = now_reg[DELAY_W-1:0];
  wire [PAYLOAD_W-1:0] chosen_stored =
      u_relq.g_type[PAYLOAD_TYPE].g_payload.payload_mem[chosen_addr];

  always @(*) begin
    if (checking) begin
      assert (count <= 5'd16);
      assert (wr_ptr == rd_ptr + count[3:0]);
      assert ({3'd0, count} == pushes_reg - releases_reg);
      assert (ahead <= 5'd16);
      assert (((ahead != {GAP_W{1'b0}}) ? ahead - 1'b1 : {GAP_W{1'b0}}) == gap_reg);
      if (count != 5'd0) begin
        assert (gap_reg != {GAP_W{1'b0}});
        assert ({1'b0, stamp_at(
            stamp_bits, rd_ptr + count[3:0] - 1'b1
        ) - now_xing} == gap_reg - 1'b1);
      end
      if (chosen_reg && !gone_reg) begin
        assert (chosen_offset < {3'd0, count});
        assert ({1'b0, stamp_at(stamp_bits, chosen_addr) - now_xing} == chosen_left_reg);
        assert (chosen_left_reg < gap_reg);
        if (watch_type == PAYLOAD_TYPE) assert (chosen_stored == chosen_payload_reg);
      end
    end
  end

  genvar position;
  generate
    for (position = 0; position + 1 < DEPTH; position = position + 1) begin : g_order
      wire [3:0] addr = rd_ptr + position;
      wire [3:0] next_addr = rd_ptr + position + 1;
      always @(*) begin
        if (checking && position + 1 < count)
          assert (stamp_at(
              stamp_bits, addr
          ) - now_xing < stamp_at(
              stamp_bits, next_addr
          ) - now_xing);
      end
    end
  endgenerate

endmodule

// ===========================================================================
// ctc_deskew_queue.v : one channel's pending queue of six entries
// ===========================================================================
`include "ctc_defs.vh"

module ctc_deskew_queue (
    input wire clk,
    input wire rst_n,

    // Queue operation
    input wire                   i_hit,
    input wire [ `CTC_TAG_W-1:0] i_hit_tag,
    input wire [`CTC_FINE_W-1:0] i_hit_fine,
    input wire                   i_done,
    input wire [ `CTC_TOT_W-1:0] i_done_tot,
    input wire                   i_done_double,
    input wire                   i_close,

    // Read by tag: map, snapshot and close
    input  wire [ `CTC_TAG_W-1:0] i_rd_tag,
    output wire                   o_rd_hit,
    output reg  [`CTC_FINE_W-1:0] o_rd_fine,
    output reg  [ `CTC_TOT_W-1:0] o_rd_tot,
    output reg                    o_rd_double,

    // Hit refused on a full queue
    output wire o_drop
);

  localparam DEPTH = `CTC_PQ_DEPTH;
  localparam PTR_W = 3;

  // -------------------------------------------------------------------------
  // Entries
  // -------------------------------------------------------------------------
  reg     [            DEPTH-1:0] valid_reg;
  reg     [ `CTC_TAG_W*DEPTH-1:0] tag_reg;
  reg     [`CTC_FINE_W*DEPTH-1:0] fine_reg;
  reg     [ `CTC_TOT_W*DEPTH-1:0] tot_reg;
  reg     [            DEPTH-1:0] double_reg;

  // Entry pushed by the channel's active hit
  reg     [            PTR_W-1:0] active_reg;
  reg                             active_valid_reg;

  // -------------------------------------------------------------------------
  // Tag matches
  // -------------------------------------------------------------------------
  // A close removes its entries at the end of the cycle before its own, so
  // the edge of the close cycle finds them free without a tag match on its
  // path. Nothing of the closing crossing is pushed or merged in that cycle.
  reg     [            DEPTH-1:0] read_match;
  reg     [            DEPTH-1:0] removed;
  reg     [            DEPTH-1:0] hit_match;
  reg     [            DEPTH-1:0] complete;
  reg     [            DEPTH-1:0] active_sel;
  integer                         entry;

  always @* begin
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      read_match[entry] = valid_reg[entry] && (tag_reg[`CTC_TAG_W*entry+:`CTC_TAG_W] == i_rd_tag);
      removed[entry] = i_close && read_match[entry];
      hit_match[entry] = valid_reg[entry] && (tag_reg[`CTC_TAG_W*entry+:`CTC_TAG_W] == i_hit_tag);
      active_sel[entry] = active_valid_reg && (active_reg == entry[PTR_W-1:0]);
      complete[entry] = i_done && active_sel[entry];
    end
  end

  // -------------------------------------------------------------------------
  // Merge, push or drop
  // -------------------------------------------------------------------------
  wire             merge = i_hit && (|hit_match);
  wire [DEPTH-1:0] free = ~valid_reg;
  wire             push = i_hit && !merge && (|free);
  assign o_drop = i_hit && !merge && !(|free);

  reg [DEPTH-1:0] push_sel;
  reg [PTR_W-1:0] push_index;

  always @* begin
    push_sel   = {DEPTH{1'b0}};
    push_index = {PTR_W{1'b0}};
    for (entry = DEPTH - 1; entry >= 0; entry = entry - 1) begin
      if (free[entry]) begin
        push_sel        = {DEPTH{1'b0}};
        push_sel[entry] = 1'b1;
        push_index      = entry[PTR_W-1:0];
      end
    end
  end

  // -------------------------------------------------------------------------
  // Entry update: completion, then edge
  // -------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {DEPTH{1'b0}};
    end else begin
      valid_reg <= (valid_reg & ~removed) | (push ? push_sel : {DEPTH{1'b0}});
    end
  end

  always @(posedge clk) begin
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      if (push && push_sel[entry]) begin
        tag_reg[`CTC_TAG_W*entry+:`CTC_TAG_W]    <= i_hit_tag;
        fine_reg[`CTC_FINE_W*entry+:`CTC_FINE_W] <= i_hit_fine;
        tot_reg[`CTC_TOT_W*entry+:`CTC_TOT_W]    <= {`CTC_TOT_W{1'b0}};
        double_reg[entry]                        <= 1'b0;
      end else begin
        if (complete[entry]) begin
          tot_reg[`CTC_TOT_W*entry+:`CTC_TOT_W] <= i_done_tot;
        end
        if ((complete[entry] && i_done_double) || (merge && hit_match[entry])) begin
          double_reg[entry] <= 1'b1;
        end
      end
    end
  end

  // A merged or dropped hit loses its completion
  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg       <= {PTR_W{1'b0}};
      active_valid_reg <= 1'b0;
    end else if (push) begin
      active_reg       <= push_index;
      active_valid_reg <= 1'b1;
    end else if (i_hit || (|complete) || (|(active_sel & removed))) begin
      active_valid_reg <= 1'b0;
    end
  end

  // -------------------------------------------------------------------------
  // Read port
  // -------------------------------------------------------------------------
  assign o_rd_hit = |read_match;

  always @* begin
    o_rd_fine   = {`CTC_FINE_W{1'b0}};
    o_rd_tot    = {`CTC_TOT_W{1'b0}};
    o_rd_double = 1'b0;
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      if (read_match[entry]) begin
        o_rd_fine   = o_rd_fine | fine_reg[`CTC_FINE_W*entry+:`CTC_FINE_W];
        o_rd_tot    = o_rd_tot | tot_reg[`CTC_TOT_W*entry+:`CTC_TOT_W];
        o_rd_double = o_rd_double | double_reg[entry];
      end
    end
  end

endmodule

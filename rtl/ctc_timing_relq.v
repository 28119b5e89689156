// =============================================================================
// ctc_timing_relq.v : stamped in-order command release queues
// =============================================================================
`include "ctc_defs.vh"

module ctc_timing_relq #(
    parameter TYPES        = 5,
    parameter DELAY_W      = 4,
    parameter PAYLOAD_TYPE = 2,
    parameter PAYLOAD_W    = 35
) (
    input wire clk,
    input wire rst_n,

    // One step per crossing, with the commands decoded in it
    input wire                     i_step,
    input wire [      DELAY_W-1:0] i_xing,
    input wire [        TYPES-1:0] i_push,
    input wire [TYPES*DELAY_W-1:0] i_delay,
    input wire [    PAYLOAD_W-1:0] i_payload,

    // Releases of this step
    output wire [    TYPES-1:0] o_release,
    output wire [PAYLOAD_W-1:0] o_payload
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  // A command is released at most 15 crossings after its decode crossing, so
  // every stored release crossing lies within 15 of the step crossing and its
  // low DELAY_W bits identify it.
  localparam DEPTH = `CTC_CMD_QUEUE_DEPTH;
  localparam PTR_W = 4;
  localparam COUNT_W = PTR_W + 1;
  localparam AHEAD_W = DELAY_W + 1;

  genvar type_index;
  generate
    for (type_index = 0; type_index < TYPES; type_index = type_index + 1) begin : g_type

      // -----------------------------------------------------------------------
      // Queue storage
      // -----------------------------------------------------------------------
      reg  [DELAY_W-1:0] stamp_mem  [0:DEPTH-1];
      reg  [  PTR_W-1:0] wr_ptr_reg;
      reg  [  PTR_W-1:0] rd_ptr_reg;
      reg  [COUNT_W-1:0] count_reg;
      reg  [AHEAD_W-1:0] ahead_reg;

      // -----------------------------------------------------------------------
      // Release crossing
      // -----------------------------------------------------------------------
      // ahead_reg holds one past the last release crossing taken, counted from
      // the previous step, so max(t, r_prev + 1) becomes a small compare.
      wire [DELAY_W-1:0] delay;
      wire [AHEAD_W-1:0] ahead_now;
      wire [AHEAD_W-1:0] offset;
      wire [DELAY_W-1:0] stamp;
      wire               empty;
      wire               head_due;
      wire               bypass;
      wire               store;
      wire               pop;

      assign delay = i_delay[type_index*DELAY_W+:DELAY_W];
      assign ahead_now = (ahead_reg != {AHEAD_W{1'b0}}) ? ahead_reg - 1'b1 : {AHEAD_W{1'b0}};
      assign offset = ({1'b0, delay} > ahead_now) ? {1'b0, delay} : ahead_now;
      assign stamp = i_xing + offset[DELAY_W-1:0];
      assign empty = (count_reg == {COUNT_W{1'b0}});
      assign head_due = !empty && (stamp_mem[rd_ptr_reg] == i_xing);
      assign bypass = empty && i_push[type_index] && (offset == {AHEAD_W{1'b0}});
      assign store = i_step && i_push[type_index] && !bypass;
      assign pop = i_step && head_due;

      // A command due in its own decode crossing must leave in this cycle, so
      // it skips the empty queue instead of being stored.
      assign o_release[type_index] = i_step && (head_due || bypass);

      // -----------------------------------------------------------------------
      // Pointers and occupancy
      // -----------------------------------------------------------------------
      always @(posedge clk) begin
        if (!rst_n) begin
          wr_ptr_reg <= {PTR_W{1'b0}};
          rd_ptr_reg <= {PTR_W{1'b0}};
          count_reg  <= {COUNT_W{1'b0}};
          ahead_reg  <= {AHEAD_W{1'b0}};
        end else if (i_step) begin
          if (store) wr_ptr_reg <= wr_ptr_reg + 1'b1;
          if (pop) rd_ptr_reg <= rd_ptr_reg + 1'b1;
          if (store && !pop) count_reg <= count_reg + 1'b1;
          else if (pop && !store) count_reg <= count_reg - 1'b1;
          ahead_reg <= i_push[type_index] ? offset + 1'b1 : ahead_now;
        end
      end

      always @(posedge clk) begin
        if (store) stamp_mem[wr_ptr_reg] <= stamp;
      end

      // -----------------------------------------------------------------------
      // Payload of the L1A queue
      // -----------------------------------------------------------------------
      if (type_index == PAYLOAD_TYPE) begin : g_payload
        reg [PAYLOAD_W-1:0] payload_mem[0:DEPTH-1];

        always @(posedge clk) begin
          if (store) payload_mem[wr_ptr_reg] <= i_payload;
        end

        assign o_payload = bypass ? i_payload : payload_mem[rd_ptr_reg];
      end

    end
  endgenerate

endmodule

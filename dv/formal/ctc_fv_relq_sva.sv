// =============================================================================
// ctc_fv_relq_sva.sv : proof properties of ctc_timing_relq for simulation
// =============================================================================
`include "ctc_defs.vh"

module ctc_fv_relq_sva #(
    parameter TYPES        = 5,
    parameter DELAY_W      = 4,
    parameter PAYLOAD_TYPE = 2,
    parameter PAYLOAD_W    = 35
) (
    input wire                     clk,
    input wire                     rst_n,
    input wire                     i_step,
    input wire [      DELAY_W-1:0] i_xing,
    input wire [        TYPES-1:0] i_push,
    input wire [TYPES*DELAY_W-1:0] i_delay,
    input wire [    PAYLOAD_W-1:0] i_payload,
    input wire [        TYPES-1:0] o_release,
    input wire [    PAYLOAD_W-1:0] o_payload
);

  typedef struct packed {
    longint unsigned      due;
    logic [PAYLOAD_W-1:0] payload;
  } command_t;

  // ---------------------------------------------------------------------------
  // Reference release queues
  // ---------------------------------------------------------------------------
  // r = max(t, r_prev + 1) per type, with crossings counted in full
  command_t                        waiting          [TYPES] [$];
  longint unsigned                 last_due         [TYPES];
  bit                              any_due          [TYPES];
  longint unsigned                 now;
  bit                              stepped;
  logic            [  DELAY_W-1:0] last_xing;
  logic            [    TYPES-1:0] expected;
  logic            [PAYLOAD_W-1:0] expected_payload;

  always @(*) begin
    longint unsigned target;
    longint unsigned due;
    expected         = '0;
    expected_payload = '0;
    for (int t = 0; t < TYPES; t++) begin
      due = 0;
      if (i_push[t]) begin
        target = now + i_delay[t*DELAY_W+:DELAY_W];
        due = (any_due[t] && last_due[t] + 1 > target) ? last_due[t] + 1 : target;
      end
      if (waiting[t].size() != 0) begin
        expected[t] = waiting[t][0].due == now;
        if (t == PAYLOAD_TYPE) expected_payload = waiting[t][0].payload;
      end else if (i_push[t] && due == now) begin
        expected[t] = 1'b1;
        if (t == PAYLOAD_TYPE) expected_payload = i_payload;
      end
    end
  end

  always @(posedge clk) begin
    longint unsigned target;
    longint unsigned due;
    if (!rst_n) begin
      for (int t = 0; t < TYPES; t++) begin
        waiting[t].delete();
        any_due[t] = 1'b0;
      end
      now = 0;
      stepped = 1'b0;
    end else if (i_step) begin
      for (int t = 0; t < TYPES; t++) begin
        if (expected[t] && waiting[t].size() != 0) void'(waiting[t].pop_front());
        if (i_push[t]) begin
          target = now + i_delay[t*DELAY_W+:DELAY_W];
          due = (any_due[t] && last_due[t] + 1 > target) ? last_due[t] + 1 : target;
          any_due[t] = 1'b1;
          last_due[t] = due;
          if (due != now) waiting[t].push_back('{due, i_payload});
        end
      end
      now = now + 1;
      stepped = 1'b1;
      last_xing <= i_xing;
    end
  end

  // ---------------------------------------------------------------------------
  // Releases
  // ---------------------------------------------------------------------------
  a_fv_relq_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      (i_step && stepped) |-> i_xing == DELAY_W'(last_xing + 1'b1))
  else $error("ctc_timing_relq: step crossing %0d does not follow %0d", i_xing, last_xing);

  a_fv_relq_release :
  assert property (@(posedge clk) disable iff (!rst_n) i_step |-> o_release == expected)
  else $error("ctc_timing_relq: releases %b, expected %b", o_release, expected);

  a_fv_relq_payload :
  assert property (@(posedge clk) disable iff (!rst_n)
      (i_step && expected[PAYLOAD_TYPE]) |-> o_payload == expected_payload)
  else $error("ctc_timing_relq: L1A payload %h, expected %h", o_payload, expected_payload);

  a_fv_relq_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !i_step |-> o_release == '0)
  else $error("ctc_timing_relq: release outside a step");

endmodule

bind ctc_timing_relq ctc_fv_relq_sva #(
    .TYPES       (TYPES),
    .DELAY_W     (DELAY_W),
    .PAYLOAD_TYPE(PAYLOAD_TYPE),
    .PAYLOAD_W   (PAYLOAD_W)
) u_ctc_fv_relq_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .i_step   (i_step),
    .i_xing   (i_xing),
    .i_push   (i_push),
    .i_delay  (i_delay),
    .i_payload(i_payload),
    .o_release(o_release),
    .o_payload(o_payload)
);

// =============================================================================
// ctc_intake_sva.sv : record timing of L1As, bound into ctc_top
// =============================================================================
`include "ctc_defs.vh"

module ctc_intake_sva (
    input wire                     clk,
    input wire                     rst_n,
    input wire [`CTC_PHASE_W-1:0]  i_phase,
    input wire                     s_str_valid,
    input wire                     decide,
    input wire                     decide_frame,
    input wire                     rec_done,
    input wire [              2:0] rec_pos_reg
);

  // A stream request released in r or r-1 arrives at most 18 cycles before
  // the slot decision (r, 9) of an L1A, so at most 17 cycles pass after it
  localparam longint STREAM_QUIET = 18;
  localparam longint PHASE_QUIET = 40;

  longint cycle_count;
  longint since_stream;
  longint regular;
  logic [`CTC_PHASE_W-1:0] phase_before;
  longint decision_cycle[$];
  bit     decision_checked[$];

  initial begin
    cycle_count  = 0;
    since_stream = 0;
    regular      = 0;
  end

  always @(posedge clk) begin
    cycle_count  <= cycle_count + 1;
    since_stream <= s_str_valid ? 0 : since_stream + 1;
    phase_before <= i_phase;
    regular      <= (i_phase == ((phase_before == 4'd9) ? 4'd0 : phase_before + 4'd1)) ?
                    regular + 1 : 0;
  end

  // Last record WIN_LEN cycles after the decision, or 7 at WIN_LEN 5
  always @(posedge clk) begin
    if (!rst_n) begin
      decision_cycle.delete();
      decision_checked.delete();
    end else begin
      if (rec_done && decision_cycle.size() > 0) begin
        longint offset;
        longint expected;
        offset   = cycle_count - decision_cycle[0];
        expected = (rec_pos_reg == 3'd4) ? 7 : rec_pos_reg + 1;
        if (decision_checked[0] && regular >= offset + PHASE_QUIET)
          a_last_record_time :
          assert (offset == expected)
          else $error("ctc_intake: last record of an L1A %0d cycles after its decision, %0d expected",
                      offset, expected);
        void'(decision_cycle.pop_front());
        void'(decision_checked.pop_front());
      end
      if (decide) begin
        decision_cycle.push_back(cycle_count);
        decision_checked.push_back(!decide_frame && since_stream >= STREAM_QUIET &&
                                   regular >= PHASE_QUIET);
      end
    end
  end

endmodule

bind ctc_top ctc_intake_sva u_ctc_intake_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .i_phase     (tb_phase),
    .s_str_valid (str_valid),
    .decide      (u_derand.decide),
    .decide_frame(u_derand.u_slots.decide_frame),
    .rec_done    (u_derand.rec_done),
    .rec_pos_reg (u_derand.rec_pos_reg)
);

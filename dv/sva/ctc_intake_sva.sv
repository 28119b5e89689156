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
    input wire                     s_r3_valid,
    input wire                     r3_decide,
    input wire                     rec_done,
    input wire                     run_ready,
    input wire [             16:0] run_size,
    input wire [              2:0] rec_pos_reg,
    input wire                     s_l1a_valid,
    input wire [              2:0] l1a_len,
    input wire                     l1a_extra_before,
    input wire                     l1a_extra_after,
    input wire [              2:0] str_len,
    input wire [              2:0] i_admit,
    input wire                     read_ready
);

  // A stream request released in r-3 to r arrives at most 38 cycles before
  // the slot decision (r, 9) of an L1A, so at most 37 cycles pass after it.
  // Its reads can delay the L1As of the next two crossings.
  localparam longint STREAM_QUIET = 38;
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

  // ---------------------------------------------------------------------------
  // Read schedule
  // ---------------------------------------------------------------------------
  // The reads of each admitted request are issued, refused, reserved, offered
  // and taken by the rules of the record timing table, and the last record
  // taken must fall in the cycle of the block's own. A refused request has no
  // reads and no records. Refused stream requests and R3s leave at their
  // decision. Refused L1As leave as runs, each in a cycle of its own in which
  // no record is taken, and only once every request ahead has left. The run
  // sizes are the block's, checked here to be decided refused L1As with no
  // admitted request between them.
  localparam int RESERVED    = 6;
  localparam int ADMIT_LIMIT = 16;

  typedef struct {
    longint arrive;
    longint order;
    int     reads;
    int     window_first;
    int     window_last;
  } request_t;

  typedef struct {
    longint offer;
    longint order;
    bit     last;
  } record_t;

  request_t requests[$];
  record_t  offers[$];
  longint   leaving[$];
  bit       admitted_of[longint];
  longint   arrived;
  int       read_index;
  bit       read_held;
  longint   last_accept;
  int       windows_issued;
  int       records_taken;
  int       taken_before;
  longint   decided;
  int       admitted_waiting;

  always @(posedge clk) begin
    if (!rst_n) begin
      requests.delete();
      offers.delete();
      leaving.delete();
      admitted_of.delete();
      arrived          <= 0;
      read_index       <= 0;
      read_held        <= 1'b0;
      last_accept      <= -1;
      windows_issued   <= 0;
      records_taken    <= 0;
      taken_before     <= 0;
      decided          <= 0;
      admitted_waiting <= 0;
    end else begin
      bit       model_done;
      bit       admitted_done;
      bit       present;
      bit       window;
      bit       admit;
      bit [2:0] admit_model;
      int       index;
      int       ahead;
      longint   order;
      request_t head;
      record_t  record;

      // Take, or let a refused run leave
      model_done    = 1'b0;
      admitted_done = 1'b0;
      if (run_ready) begin
        bit run_ok;
        run_ok = 1'b1;
        for (longint member = 0; member < longint'(run_size); member++) begin
          if (leaving.size() == 0 || leaving[0] >= decided || admitted_of[leaving[0]]) begin
            run_ok = 1'b0;
            break;
          end
          admitted_of.delete(leaving[0]);
          void'(leaving.pop_front());
        end
        a_run_schedule :
        assert (run_ok)
        else $error("ctc_intake: run of %0d refused L1As leaves ahead of the read schedule", run_size);
      end else if (leaving.size() > 0 && leaving[0] < decided && admitted_of[leaving[0]]) begin
        order = leaving[0];
        if (offers.size() > 0 && offers[0].order == order &&
                     offers[0].offer <= cycle_count) begin
          model_done    = offers[0].last;
          admitted_done = offers[0].last;
          void'(offers.pop_front());
          records_taken <= records_taken + 1;
        end
        if (model_done) begin
          void'(leaving.pop_front());
          admitted_of.delete(order);
        end
      end
      taken_before <= records_taken;

      a_last_record_schedule :
      assert (model_done == rec_done)
      else $error("ctc_intake: last record taken %0d, read schedule gives %0d", rec_done, model_done);

      // Issue and accept
      present = 1'b0;
      index   = read_index;
      if (requests.size() > 0) begin
        head   = requests[0];
        window = index >= head.window_first && index <= head.window_last;
        if (read_held) begin
          present = 1'b1;
        end else if (cycle_count >= head.arrive + 2 && cycle_count > last_accept &&
                     (!window || windows_issued - taken_before < RESERVED)) begin
          present = 1'b1;
          if (window) windows_issued <= windows_issued + 1;
        end
        if (present && read_ready) begin
          read_held   <= 1'b0;
          last_accept <= cycle_count;
          if (window) begin
            record.offer    = cycle_count + 4;
            record.order    = head.order;
            record.last     = index == head.window_last;
            offers.push_back(record);
          end
          if (index == head.reads - 1) begin
            void'(requests.pop_front());
            read_index <= 0;
          end else begin
            read_index <= index + 1;
          end
        end else begin
          read_held <= present;
        end
      end

      // Arrivals, in the queue order stream request, L1A, regional request.
      // A request is admitted while fewer than 16 admitted requests, with
      // those admitted ahead of it in this cycle, wait for their last record.
      order       = arrived;
      ahead       = 0;
      admit_model = 3'b000;
      head.arrive = cycle_count;
      for (int kind = 0; kind < 3; kind++) begin
        bit valid;
        valid = kind == 0 ? s_str_valid : (kind == 1 ? s_l1a_valid : s_r3_valid);
        if (!valid) continue;
        admit = admitted_waiting + ahead < ADMIT_LIMIT;
        admit_model[kind] = admit;
        head.order = order;
        if (kind == 0) begin
          head.reads        = str_len;
          head.window_first = 0;
          head.window_last  = str_len - 1;
        end else if (kind == 1) begin
          head.reads        = l1a_extra_before + l1a_len + l1a_extra_after;
          head.window_first = l1a_extra_before;
          head.window_last  = l1a_extra_before + l1a_len - 1;
        end else begin
          head.reads        = 1;
          head.window_first = 0;
          head.window_last  = 0;
        end
        if (admit) begin
          requests.push_back(head);
          ahead++;
        end
        admitted_of[order] = admit;
        if (admit || kind == 1) leaving.push_back(order);
        order++;
      end

      a_admit_schedule :
      assert ((!s_str_valid || i_admit[0] == admit_model[0]) &&
              (!s_l1a_valid || i_admit[1] == admit_model[1]) &&
              (!s_r3_valid || i_admit[2] == admit_model[2]))
      else $error("ctc_intake: admission %b, read schedule gives %b", i_admit, admit_model);

      arrived          <= order;
      admitted_waiting <= admitted_waiting + ahead - (admitted_done ? 1 : 0);
      decided          <= decided + (decide ? 1 : 0) + (r3_decide ? 1 : 0);
    end
  end

  // Last record WIN_LEN cycles after the decision
  always @(posedge clk) begin
    if (!rst_n) begin
      decision_cycle.delete();
      decision_checked.delete();
    end else begin
      if (rec_done && decision_cycle.size() > 0) begin
        longint offset;
        longint expected;
        offset   = cycle_count - decision_cycle[0];
        expected = rec_pos_reg + 1;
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
                                   regular >= PHASE_QUIET && admitted_of.exists(decided) &&
                                   admitted_of[decided]);
      end
      // A regional request's one record follows the schedule check above only
      if (r3_decide) begin
        decision_cycle.push_back(cycle_count);
        decision_checked.push_back(1'b0);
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
    .s_r3_valid  (r3_valid),
    .r3_decide   (u_derand.r3_decide),
    .rec_done    (u_derand.rec_done),
    .run_ready   (u_derand.run_ready),
    .run_size    ({1'b0, u_derand.run_more} + 17'd1),
    .rec_pos_reg (u_derand.rec_pos_reg),
    .s_l1a_valid (l1a_valid),
    .l1a_len     (l1a_len),
    .l1a_extra_before(u_match.l1a_extra_before),
    .l1a_extra_after (u_match.l1a_extra_after),
    .str_len     (str_len),
    .i_admit     (request_admit),
    .read_ready  (l1rd_ready)
);

// =============================================================================
// tb_fv_stream.sv : random traffic through the streaming proof harness
// =============================================================================
`include "ctc_defs.vh"

module tb_fv_stream #(
    parameter N_BOARDS = 4
);

  localparam N_CH = 16 * N_BOARDS;
  localparam REC_W = `CTC_REC_W(N_CH);

  // Record fields
  localparam R_COUNT = N_CH + 428;
  localparam R_TRUNC = N_CH + 437;
  localparam R_OVF = N_CH + 438;

  // ---------------------------------------------------------------------------
  // Test settings
  // ---------------------------------------------------------------------------
  string       mode;
  int          cycles;  // cycles of traffic before the drain
  int          str_pct;  // stream request per crossing
  int          l1a_pct;  // L1A per crossing
  int          ready_pct;  // m_data_ready per cycle
  int          stall_pct;  // chance per crossing of a long ready-low stall
  int          slots_change_pct;  // chance per crossing of a new STREAM_SLOTS
  int          pick_pct;  // chance that a release is watched
  int          hits_max;  // largest COUNT in a record
  int          min_frames;
  int          min_lost;
  int          min_events;

  // ---------------------------------------------------------------------------
  // Harness inputs
  // ---------------------------------------------------------------------------
  logic                        clk = 1'b0;
  logic                        rst_n = 1'b0;
  logic                        str_request = 1'b0;
  logic [`CTC_FRAME_LEN_W-1:0] str_len_raw = '0;
  logic [     `CTC_BCID_W-1:0] str_bcid = '0;
  logic                        l1a_request = 1'b0;
  logic [     `CTC_XING_W-1:0] l1a_trig = '0;
  logic [  `CTC_WIN_LEN_W-1:0] l1a_len_raw = '0;
  logic [  `CTC_WIN_LEN_W-1:0] l1a_pre_raw = '0;
  logic [    `CTC_PHASE_W-1:0] write_phase = '0;
  logic                        rd_ready_raw = 1'b0;
  logic [           REC_W-1:0] rd_rec = '0;
  logic [ `CTC_REC_FLAG_W-1:0] rd_flags = '0;
  logic [ `CTC_BUSY_THR_W-1:0] busy_threshold_raw = 5'd2;
  logic [`CTC_STREAM_SLOTS_W-1:0] stream_slots_raw = 5'd8;
  logic                        data_ready = 1'b0;
  logic                        pick = 1'b0;

  longint                      cycle = 0;
  bit                          traffic_on = 1'b0;
  int                          stall_left = 0;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  ctc_fv_stream #(
      .N_BOARDS(N_BOARDS)
  ) u_harness (
      .clk               (clk),
      .rst_n             (rst_n),
      .str_request       (str_request),
      .str_len_raw       (str_len_raw),
      .str_bcid          (str_bcid),
      .l1a_request       (l1a_request),
      .l1a_trig          (l1a_trig),
      .l1a_len_raw       (l1a_len_raw),
      .l1a_pre_raw       (l1a_pre_raw),
      .write_phase       (write_phase),
      .rd_ready_raw      (rd_ready_raw),
      .rd_rec            (rd_rec),
      .rd_flags          (rd_flags),
      .busy_threshold_raw(busy_threshold_raw),
      .stream_slots_raw  (stream_slots_raw),
      .data_ready        (data_ready),
      .pick              (pick)
  );

  // ---------------------------------------------------------------------------
  // Random drive
  // ---------------------------------------------------------------------------
  function automatic logic [REC_W-1:0] random_record();
    logic [REC_W-1:0] record;
    for (int i = 0; i < REC_W; i += 32) record[i+:32] = $urandom;
    record[R_COUNT+:9] = 9'($urandom_range(0, hits_max));
    record[R_TRUNC]    = $urandom_range(0, 99) < 3;
    record[R_OVF]      = $urandom_range(0, 99) < 3;
    return record;
  endfunction

  wire [3:0] phase = u_harness.phase_reg;

  always @(posedge clk) begin
    str_request  <= traffic_on && phase == 4'd0 && $urandom_range(0, 99) < str_pct;
    l1a_request  <= traffic_on && phase == 4'd2 && $urandom_range(0, 99) < l1a_pct;
    str_len_raw  <= 3'($urandom);
    str_bcid     <= 12'($urandom);
    l1a_trig     <= 16'($urandom);
    l1a_len_raw  <= 3'($urandom);
    l1a_pre_raw  <= 3'($urandom);
    rd_ready_raw <= $urandom_range(0, 1);
    rd_rec       <= random_record();
    rd_flags     <= 3'($urandom) & {$urandom_range(0, 9) == 0, $urandom_range(0, 9) == 0,
        $urandom_range(0, 9) == 0};
    pick         <= $urandom_range(0, 99) < pick_pct;

    if (phase == 4'd9 && traffic_on && $urandom_range(0, 99) < slots_change_pct)
      stream_slots_raw <= 5'($urandom_range(0, 20));
    if (phase == 4'd9 && traffic_on && stall_left == 0 && $urandom_range(0, 99) < stall_pct)
      stall_left = $urandom_range(50, 2000);

    if (stall_left > 0) begin
      stall_left--;
      data_ready <= 1'b0;
    end else begin
      data_ready <= !traffic_on || $urandom_range(0, 99) < ready_pct;
    end
  end

  // ---------------------------------------------------------------------------
  // Outcomes seen by the checker
  // ---------------------------------------------------------------------------
  int frames_checked = 0;
  int lost_checked = 0;
  int events_checked = 0;
  int lost_total = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_harness.u_ctc_fv_stream_sva.own_lost) lost_checked++;
      if (u_harness.u_ctc_fv_stream_sva.lost) lost_total++;
      if (u_harness.u_ctc_fv_stream_sva.pending && !u_harness.u_ctc_fv_stream_sva.own_lost &&
          u_harness.u_ctc_fv_stream_sva.header && u_harness.u_ctc_fv_stream_sva.ahead_reg == 0) begin
        if (u_harness.u_ctc_fv_stream_sva.watch_frame_reg) frames_checked++;
        else events_checked++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("MODE=%s", mode)) mode = "random";
    cycles           = 60000;
    str_pct          = 60;
    l1a_pct          = 20;
    ready_pct        = 95;
    stall_pct        = 0;
    slots_change_pct = 0;
    pick_pct         = 30;
    hits_max         = 4;
    min_frames       = 100;
    min_lost         = 0;
    min_events       = 50;
    case (mode)
      "random": begin
        stream_slots_raw = 5'($urandom_range(1, 16));
      end
      // Stalls of 50 to 2000 cycles fill about half of the run. More often
      // they keep the readout port below the L1A rate, the waiting requests
      // stay above their limit of 112 and nearly every frame is lost.
      "stall": begin
        cycles           = 400000;
        pick_pct         = 60;
        min_frames       = 10;
        min_lost         = 20;
        stall_pct        = 1;
        l1a_pct          = 60;
        ready_pct        = 70;
        stream_slots_raw = 5'd8;
      end
      "slots": begin
        cycles           = 300000;
        pick_pct         = 60;
        min_lost         = 20;
        slots_change_pct = 5;
        ready_pct        = 60;
        hits_max         = 12;
      end
      // L1As in every crossing keep the slots full. The ready rate lets
      // the busy runs drain between stalls, so watched requests still
      // reach their outcomes.
      "busy": begin
        cycles           = 1200000;
        pick_pct         = 60;
        min_frames       = 0;
        min_events       = 20;
        min_lost         = 20;
        l1a_pct          = 100;
        str_pct          = 30;
        ready_pct        = 80;
        stall_pct        = 1;
        busy_threshold_raw = 5'($urandom_range(0, 16));
      end
      "run": begin
        cycles           = 1500;
        pick_pct         = 100;
        min_frames       = 0;
        min_events       = 1;
        l1a_pct          = 100;
        str_pct          = 0;
        ready_pct        = 0;
      end
      default: begin
        $display("TEST FAILED tb_fv_stream: unknown mode %s", mode);
        $finish;
      end
    endcase
    void'($value$plusargs("CYCLES=%d", cycles));
    void'($value$plusargs("STR_PCT=%d", str_pct));
    void'($value$plusargs("READY_PCT=%d", ready_pct));
    write_phase = 4'($urandom_range(0, 9));

    $display("TEST STARTED tb_fv_stream mode=%s N_BOARDS=%0d", mode, N_BOARDS);
    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    traffic_on = 1'b1;
    repeat (cycles) @(posedge clk);

    // Drain with the stream ready, until every request has its outcome
    traffic_on = 1'b0;
    stall_left = 0;
    while (u_harness.u_ctc_fv_stream_sva.owed_reg != 0 && cycle < 4 * cycles + 200000)
      @(posedge clk);
    repeat (100) @(posedge clk);

    $display("tb_fv_stream %s: %0d frames, %0d lost frames and %0d events checked, %0d lost in all",
             mode, frames_checked, lost_checked, events_checked, lost_total);
    if (u_harness.u_ctc_fv_stream_sva.owed_reg != 0)
      $display("TEST FAILED tb_fv_stream %s: %0d requests without an outcome after the drain",
               mode, u_harness.u_ctc_fv_stream_sva.owed_reg);
    else if (frames_checked < min_frames || events_checked < min_events || lost_checked < min_lost)
      $display("TEST FAILED tb_fv_stream %s: too few outcomes checked", mode);
    else $display("TEST PASSED tb_fv_stream %s", mode);
    $finish;
  end

endmodule

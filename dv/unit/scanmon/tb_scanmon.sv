// =============================================================================
// tb_scanmon.sv : histogram banks, swap and readout of ctc_scanmon
// =============================================================================
`include "ctc_defs.vh"

module tb_scanmon;

  parameter N_BOARDS  = 4;
  parameter POP_PHASE = 3;
  parameter REC_PHASE = 5;
  parameter HEAVY     = 0;

  localparam N_CH      = 16 * N_BOARDS;
  localparam REC_W     = `CTC_REC_W(N_CH);
  localparam REC_DELAY = `CTC_REC_DELAY;
  localparam GUARD     = `CTC_SWAP_GUARD + REC_DELAY;
  localparam SWAPS     = 3;

  // ---------------------------------------------------------------------------
  // Clock and device under test
  // ---------------------------------------------------------------------------
  logic                     clk = 1'b0;
  logic                     rst_n;
  logic                     pop_valid;
  logic [15:0]              pop_xing;
  logic [N_CH-1:0]          pop_hit;
  logic [6*N_CH-1:0]        pop_fine;
  logic                     rec_valid;
  logic [15:0]              rec_xing;
  logic [REC_W-1:0]         rec;
  logic                     tb_valid;
  logic [15:0]              tb_trig;
  logic [15*N_BOARDS-1:0]   tb_counts;
  logic [3:0]               hist_board;
  logic                     swap;
  logic                     release_cmd;
  logic                     clear;
  logic                     reg_rd;
  logic [15:0]              reg_addr;
  wire                      reg_ack;
  wire  [15:0]              reg_rdata;

  always #5 clk = ~clk;

  ctc_scanmon #(
      .N_BOARDS (N_BOARDS)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_pop_valid (pop_valid),
      .s_pop_xing  (pop_xing),
      .s_pop_hit   (pop_hit),
      .s_pop_fine  (pop_fine),
      .s_rec_valid (rec_valid),
      .s_rec_xing  (rec_xing),
      .s_rec       (rec),
      .s_tb_valid  (tb_valid),
      .s_tb_trig   (tb_trig),
      .s_tb_counts (tb_counts),
      .i_hist_board(hist_board),
      .i_swap      (swap),
      .i_release   (release_cmd),
      .i_clear     (clear),
      .i_reg_rd    (reg_rd),
      .i_reg_addr  (reg_addr),
      .o_reg_ack   (reg_ack),
      .o_reg_rdata (reg_rdata)
  );

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  int unsigned fine_model  [2][N_CH][40];
  int unsigned bcid_model  [2][3564];
  int unsigned triple_model[2][N_BOARDS][4];
  int          cur_bank;
  int          swap_xing;
  bit          draining;
  bit          swap_armed;
  longint      swap_cycle;
  int          total_pops;
  int          checks;
  int          errors;
  longint      cycle;

  function automatic int bank_of(int xing);
    if (draining && (xing < swap_xing)) return 1 - cur_bank;
    return cur_bank;
  endfunction

  function automatic int unsigned sat16(int unsigned value);
    return (value > 65535) ? 65535 : value;
  endfunction

  task automatic check(string what, logic [31:0] seen, logic [31:0] expected);
    checks++;
    if (seen !== expected) begin
      errors++;
      if (errors < 20) $error("%s: seen %0d expected %0d", what, seen, expected);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Register reads
  // ---------------------------------------------------------------------------
  task automatic read_reg(input logic [15:0] addr, output logic [15:0] data);
    int wait_cycles;
    @(negedge clk);
    reg_rd   = 1'b1;
    reg_addr = addr;
    @(negedge clk);
    reg_rd = 1'b0;
    wait_cycles = 0;
    while (!reg_ack) begin
      @(negedge clk);
      wait_cycles++;
      if (wait_cycles > 60) $fatal(1, "no register acknowledge for 0x%04h", addr);
    end
    data = reg_rdata;
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus state
  // ---------------------------------------------------------------------------
  int          xing;
  int          bcid;
  int          phase;
  bit          heavy_now;
  logic [N_CH-1:0]   saved_hit;
  logic [6*N_CH-1:0] saved_fine;
  bit                saved_valid;

  task automatic drive_cycle();
    int c;
    int b;
    int hits;
    pop_valid   = 1'b0;
    rec_valid   = 1'b0;
    tb_valid    = 1'b0;
    if (phase == POP_PHASE) begin
      pop_valid = 1'b1;
      pop_xing  = xing[15:0];
      pop_hit   = '0;
      for (c = 0; c < N_CH; c++) begin
        if (heavy_now || ($urandom_range(99) < 5)) begin
          pop_hit[c] = 1'b1;
          pop_fine[6*c+:6] = 6'($urandom_range(39));
        end
      end
    end
    if (phase == REC_PHASE) begin
      rec_valid = 1'b1;
      rec_xing  = xing[15:0];
      rec       = '0;
      for (c = 0; c < N_CH; c++) rec[c] = ($urandom_range(99) < 10);
      rec[`CTC_REC_BCID_LSB(N_CH)+:12] = 12'(bcid);
    end
    if ((phase == 7) && (xing > 30) && ($urandom_range(3) == 0)) begin
      tb_valid = 1'b1;
      tb_trig  = 16'(xing - 20 - $urandom_range(5));
      for (b = 0; b < 3 * N_BOARDS; b++) tb_counts[5*b+:5] = 5'($urandom_range(16));
    end
  endtask

  // Model updates follow the inputs of each cycle
  task automatic model_cycle();
    int c;
    int b;
    int k;
    int hits;
    if (rec_valid && dut.ready_reg) begin
      if (swap_armed && (cycle - swap_cycle >= GUARD + 1) && (bcid == 0)) begin
        swap_armed = 1'b0;
        cur_bank   = 1 - cur_bank;
        swap_xing  = xing;
        draining   = 1'b1;
      end
      hits = 0;
      for (c = 0; c < 16; c++) hits += rec[16*hist_board+c];
      b = bank_of(xing);
      bcid_model[b][bcid] = sat16(bcid_model[b][bcid] + hits);
    end
    if (pop_valid && dut.ready_reg) begin
      saved_valid = 1'b1;
      saved_hit   = pop_hit;
      saved_fine  = pop_fine;
    end
    // Pops count once the record of their crossing has set the bank
    if (saved_valid && ((REC_PHASE <= phase) || (POP_PHASE > REC_PHASE))) begin
      saved_valid = 1'b0;
      b = bank_of(xing);
      for (c = 0; c < N_CH; c++) begin
        if (saved_hit[c]) begin
          total_pops++;
          fine_model[b][c][saved_fine[6*c+:6]] = sat16(fine_model[b][c][saved_fine[6*c+:6]] + 1);
        end
      end
    end
    if (tb_valid && dut.ready_reg) begin
      b = bank_of(tb_trig);
      for (k = 0; k < N_BOARDS; k++) begin
        triple_model[b][k][0] += tb_counts[5*(3*k+0)+:5];
        triple_model[b][k][1] += tb_counts[5*(3*k+1)+:5];
        triple_model[b][k][2] += tb_counts[5*(3*k+2)+:5];
        triple_model[b][k][3] += 1;
      end
    end
  endtask


  // ---------------------------------------------------------------------------
  // Frozen-bank comparison
  // ---------------------------------------------------------------------------
  task automatic compare_frozen(int bank);
    logic [15:0] data;
    logic [15:0] high;
    int c;
    int f;
    int n;
    int k;
    int unsigned lost_before;
    for (c = 0; c < N_CH; c++) begin
      for (f = 0; f < 40; f++) begin
        read_reg(16'(`CTC_A_FINE_HIST + 64 * c + f), data);
        check($sformatf("fine[%0d][%0d]", c, f), data, fine_model[bank][c][f]);
      end
    end
    for (n = 0; n < 3564; n++) begin
      read_reg(16'(`CTC_A_BCID_HIST + n), data);
      check($sformatf("bcid[%0d]", n), data, bcid_model[bank][n]);
    end
    for (c = 0; c < N_BOARDS; c++) begin
      for (k = 0; k < 4; k++) begin
        read_reg(16'(`CTC_A_TRIPLE + 8 * c + 2 * k), data);
        read_reg(16'(`CTC_A_TRIPLE + 8 * c + 2 * k + 1), high);
        check($sformatf("triple[%0d][%0d]", c, k), {high[7:0], data}, triple_model[bank][c][k]);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  logic [15:0] status;
  logic [15:0] value;
  int          swaps_done;
  int          frozen_bank;
  int          step;

  always @(posedge clk) cycle++;

  initial begin
    cycle       = 0;
    checks      = 0;
    errors      = 0;
    total_pops  = 0;
    cur_bank    = 0;
    swap_xing   = 0;
    draining    = 1'b0;
    swap_armed  = 1'b0;
    saved_valid = 1'b0;
    rst_n       = 1'b0;
    pop_valid   = 1'b0;
    rec_valid   = 1'b0;
    tb_valid    = 1'b0;
    pop_hit     = '0;
    pop_fine    = '0;
    rec         = '0;
    tb_counts   = '0;
    tb_trig     = '0;
    pop_xing    = '0;
    rec_xing    = '0;
    hist_board  = 4'd1;
    swap        = 1'b0;
    release_cmd = 1'b0;
    clear       = 1'b0;
    reg_rd      = 1'b0;
    reg_addr    = '0;
    xing        = 0;
    bcid        = 3300;
    phase       = 0;
    $display("TEST STARTED");
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // A reset in the middle of the first sweep starts it again
    repeat (200) @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    read_reg(`CTC_A_SCAN_STATUS, status);
    check("status after reset", status[0], 0);
    read_reg(`CTC_A_SWAP_XING, value);
    check("swap crossing after reset", value, 0);

    fork
      begin : traffic
        forever begin
          @(negedge clk);
          drive_cycle();
          model_cycle();
          phase++;
          if (phase == 10) begin
            phase = 0;
            xing++;
            bcid = (bcid == 3563) ? 0 : bcid + 1;
            heavy_now = (HEAVY != 0) ? ($urandom_range(7) == 0) : ((xing % 64) == 0);
          end
        end
      end
      begin : control
        step = 0;
        do begin
          read_reg(`CTC_A_SCAN_STATUS, status);
        end while (!status[0]);
        swaps_done = 0;
        while (swaps_done < SWAPS) begin
          // Request a swap; the model arms from the cycle of the pulse
          @(negedge clk);
          swap = 1'b1;
          @(negedge clk);
          swap = 1'b0;
          if (!swap_armed) begin
            swap_armed = 1'b1;
            swap_cycle = cycle - 1;
          end
          // Frozen bank appears after the drain
          do begin
            repeat (200) @(negedge clk);
            read_reg(`CTC_A_SCAN_STATUS, status);
          end while (!status[1]);
          draining = 1'b0;
          read_reg(`CTC_A_SWAP_XING, value);
          check("swap crossing", value, 16'(swap_xing));
          frozen_bank = 1 - cur_bank;
          compare_frozen(frozen_bank);
          read_reg(`CTC_A_HIST_LOST_CNT, value);
          if (HEAVY == 0) check("lost increments", value, 0);
          // A swap together with the release waits for the sweep
          @(negedge clk);
          release_cmd = 1'b1;
          swap        = (swaps_done == 1);
          @(negedge clk);
          release_cmd = 1'b0;
          swap        = 1'b0;
          read_reg(`CTC_A_SCAN_STATUS, status);
          check("frozen after release", status[1], 0);
          if (swaps_done == 1) check("swap pending", status[2], 1);
          do begin
            read_reg(`CTC_A_SCAN_STATUS, status);
          end while (status[3]);
          for (int c = 0; c < N_CH; c++)
            for (int f = 0; f < 40; f++) fine_model[frozen_bank][c][f] = 0;
          for (int n = 0; n < 3564; n++) bcid_model[frozen_bank][n] = 0;
          for (int c = 0; c < N_BOARDS; c++)
            for (int k = 0; k < 4; k++) triple_model[frozen_bank][c][k] = 0;
          if (swaps_done == 1) begin
            swap_armed = 1'b1;
            swap_cycle = cycle;
            do begin
              repeat (200) @(negedge clk);
              read_reg(`CTC_A_SCAN_STATUS, status);
            end while (!status[1]);
            draining = 1'b0;
            read_reg(`CTC_A_SWAP_XING, value);
            check("pending swap crossing", value, 16'(swap_xing));
            compare_frozen(1 - cur_bank);
            @(negedge clk);
            release_cmd = 1'b1;
            @(negedge clk);
            release_cmd = 1'b0;
            do begin
              read_reg(`CTC_A_SCAN_STATUS, status);
            end while (status[3]);
            for (int c = 0; c < N_CH; c++)
              for (int f = 0; f < 40; f++) fine_model[1 - cur_bank][c][f] = 0;
            for (int n = 0; n < 3564; n++) bcid_model[1 - cur_bank][n] = 0;
            for (int c = 0; c < N_BOARDS; c++)
              for (int k = 0; k < 4; k++) triple_model[1 - cur_bank][c][k] = 0;
          end
          swaps_done++;
        end
        disable traffic;
      end
    join

    if (HEAVY != 0) begin
      read_reg(`CTC_A_HIST_LOST_CNT, value);
      $display("lost increments under heavy load: %0d of %0d pops", value, total_pops);
    end
    $display("checks %0d errors %0d pops %0d", checks, errors, total_pops);
    if (errors == 0 && checks > 1000) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED");
    $finish;
  end

  // Cycle watchdog
  initial begin
    #(10 * 4_000_000);
    $fatal(1, "watchdog: test did not finish");
  end

endmodule

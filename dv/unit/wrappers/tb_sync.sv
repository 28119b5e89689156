// =============================================================================
// tb_sync.sv : latency and reset test of ctc_sync
// =============================================================================

module tb_sync;

  localparam WIDTH = 3;
  localparam [WIDTH-1:0] RESET_VALUE = 3'b101;
  localparam CYCLES = 5000;

  // ---------------------------------------------------------------------------
  // Clock and device under test
  // ---------------------------------------------------------------------------
  logic             clk = 1'b0;
  logic             rst_n;
  logic [WIDTH-1:0] async_in;
  logic [WIDTH-1:0] sync_out;

  always #5 clk = ~clk;

  ctc_sync #(
      .WIDTH      (WIDTH),
      .RESET_VALUE(RESET_VALUE)
  ) dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .i_async(async_in),
      .o_sync (sync_out)
  );

  // ---------------------------------------------------------------------------
  // Reference pipeline
  // ---------------------------------------------------------------------------
  logic [WIDTH-1:0] stage            [2];
  int               checks = 0;
  int               errors = 0;
  int               resets = 0;
  int               reset_checks = 0;
  bit               started = 1'b0;

  always @(posedge clk) begin
    if (started) begin
      checks++;
      if (sync_out !== stage[1]) begin
        errors++;
        if (errors < 10) $error("o_sync %b expected %b", sync_out, stage[1]);
      end
      if (sync_out === RESET_VALUE && stage[1] === RESET_VALUE) reset_checks++;
    end
    if (!rst_n) begin
      stage[0] = RESET_VALUE;
      stage[1] = RESET_VALUE;
      started  = 1'b1;
    end else begin
      stage[1] = stage[0];
      stage[0] = async_in;
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  // Inputs change away from the clock edge, as an asynchronous source would.
  initial begin
    repeat (CYCLES + 100) @(posedge clk);
    $error("TEST FAILED tb_sync: watchdog");
    $fatal(1);
  end

  initial begin
    $display("TEST STARTED tb_sync");
    rst_n    = 1'b0;
    async_in = '0;
    repeat (3) @(posedge clk);
    #2 rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      #3 async_in = WIDTH'($urandom);
      if ($urandom_range(199) == 0) begin
        rst_n = 1'b0;
        resets++;
        repeat ($urandom_range(2)) @(posedge clk);
        @(posedge clk);
        #2 rst_n = 1'b1;
      end
    end

    if (errors == 0 && checks >= CYCLES && resets > 5 && reset_checks > resets) begin
      $display("TEST PASSED tb_sync checks=%0d resets=%0d", checks, resets);
    end else begin
      $error("TEST FAILED tb_sync errors=%0d checks=%0d resets=%0d", errors, checks, resets);
    end
    $finish;
  end

endmodule

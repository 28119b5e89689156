// =============================================================================
// tb_secded.sv : exhaustive single and double error test of SECDED
// =============================================================================

module tb_secded;

  localparam DATA_W = 64;
  localparam CODE_W = 72;
  localparam CHECK_W = 7;
  localparam N_RANDOM = 10;
  localparam N_WORDS = 8 + N_RANDOM;
  localparam N_PAIRS = CODE_W * (CODE_W - 1) / 2;

  // ---------------------------------------------------------------------------
  // Devices under test
  // ---------------------------------------------------------------------------
  logic [DATA_W-1:0] enc_data;
  logic [CODE_W-1:0] enc_code;
  logic [CODE_W-1:0] dec_code;
  logic [DATA_W-1:0] dec_data;
  logic              dec_sbe;
  logic              dec_dbe;

  ctc_secded_enc u_enc (
      .i_data(enc_data),
      .o_code(enc_code)
  );

  ctc_secded_dec u_dec (
      .i_code(dec_code),
      .o_data(dec_data),
      .o_sbe (dec_sbe),
      .o_dbe (dec_dbe)
  );

  // ---------------------------------------------------------------------------
  // Reference code built from a syndrome table
  // ---------------------------------------------------------------------------
  // Each bit is described by the syndrome it produces when it is flipped.
  // Encoding XORs the syndromes of the set data bits into the check bits,
  // decoding looks the syndrome up to find the flipped bit.
  int position_of    [DATA_W];
  int bit_at_syndrome[   128];

  function automatic void build_tables();
    int data_index = 0;
    foreach (bit_at_syndrome[s]) bit_at_syndrome[s] = -1;
    for (int position = 1; position < CODE_W; position++) begin
      bit_at_syndrome[position] = position;
      if ($countones(position) > 1) begin
        position_of[data_index] = position;
        data_index++;
      end
    end
  endfunction

  function automatic logic [CODE_W-1:0] ref_encode(logic [DATA_W-1:0] data);
    logic [CHECK_W-1:0] sum = '0;
    logic [ CODE_W-1:0] code = '0;
    for (int i = 0; i < DATA_W; i++) begin
      if (data[i]) begin
        sum ^= position_of[i][CHECK_W-1:0];
        code[position_of[i]] = 1'b1;
      end
    end
    for (int k = 0; k < CHECK_W; k++) code[1<<k] = sum[k];
    code[0] = ^code;
    return code;
  endfunction

  // Returns 0 clean, 1 corrected, 2 uncorrectable
  function automatic int ref_decode(logic [CODE_W-1:0] code, output logic [DATA_W-1:0] data);
    logic [CHECK_W-1:0] sum = '0;
    int                 status;
    for (int position = 1; position < CODE_W; position++) begin
      if (code[position]) sum ^= position[CHECK_W-1:0];
    end
    if (^code == 1'b0) begin
      status = (sum == 0) ? 0 : 2;
    end else if (sum == 0) begin
      code[0] = ~code[0];
      status  = 1;
    end else if (bit_at_syndrome[sum] > 0) begin
      code[bit_at_syndrome[sum]] = ~code[bit_at_syndrome[sum]];
      status = 1;
    end else begin
      status = 2;
    end
    for (int i = 0; i < DATA_W; i++) data[i] = code[position_of[i]];
    return status;
  endfunction

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------
  int checks = 0;
  int errors = 0;

  task automatic check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 20) $error("%s", what);
    end
  endtask

  task automatic check_decode(logic [CODE_W-1:0] code, logic [DATA_W-1:0] data, int expected,
                              string what);
    logic [DATA_W-1:0] model_data;
    int                model_status;
    dec_code = code;
    #1;
    model_status = ref_decode(code, model_data);
    check(model_status == expected, $sformatf("%s: reference status %0d", what, model_status));
    check(dec_sbe === (expected == 1) && dec_dbe === (expected == 2), $sformatf(
          "%s: sbe=%b dbe=%b", what, dec_sbe, dec_dbe));
    if (expected < 2) begin
      check(dec_data === data && model_data === data, $sformatf(
            "%s: data %h expected %h", what, dec_data, data));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  logic [DATA_W-1:0] words           [N_WORDS];
  int                expected_checks;

  initial begin
    $display("TEST STARTED tb_secded");
    build_tables();

    // Hand-worked codewords
    check(ref_encode(64'h1) === 72'h00_0000_0000_0000_000F, "reference encode of bit 0");
    check(ref_encode(64'h8000_0000_0000_0000) === 72'h81_0000_0000_0000_0017,
          "reference encode of bit 63");

    words[0] = '0;
    words[1] = '1;
    words[2] = 64'h1;
    words[3] = 64'h8000_0000_0000_0000;
    words[4] = 64'hAAAA_AAAA_AAAA_AAAA;
    words[5] = 64'h5555_5555_5555_5555;
    words[6] = 64'h0123_4567_89AB_CDEF;
    words[7] = 64'hFFFF_0000_FFFF_0000;
    for (int i = 8; i < N_WORDS; i++) words[i] = {$urandom, $urandom};

    foreach (words[w]) begin
      logic [CODE_W-1:0] code;
      enc_data = words[w];
      #1;
      code = ref_encode(words[w]);
      check(enc_code === code, $sformatf("encode %h: %h expected %h", words[w], enc_code, code));
      check_decode(code, words[w], 0, $sformatf("clean %h", words[w]));

      for (int p = 0; p < CODE_W; p++) begin
        check_decode(code ^ (72'h1 << p), words[w], 1, $sformatf("word %0d flip %0d", w, p));
      end

      for (int p = 0; p < CODE_W; p++) begin
        for (int q = p + 1; q < CODE_W; q++) begin
          check_decode(code ^ (72'h1 << p) ^ (72'h1 << q), words[w], 2, $sformatf(
                       "word %0d flips %0d %0d", w, p, q));
        end
      end
    end

    // Two anchors, then per word one encode, three clean checks, three per
    // single flip and two per double flip
    expected_checks = 2 + N_WORDS * (1 + 3 + 3 * CODE_W + 2 * N_PAIRS);
    if (errors == 0 && checks == expected_checks) begin
      $display("TEST PASSED tb_secded checks=%0d", checks);
    end else begin
      $error("TEST FAILED tb_secded errors=%0d checks=%0d of %0d", errors, checks, expected_checks);
    end
    $finish;
  end

endmodule

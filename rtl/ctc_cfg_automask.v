// ===========================================================================
// ctc_cfg_automask.v : triplicated automatic channel mask
// ===========================================================================

module ctc_cfg_automask #(
    parameter N_CH = 256
) (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire                 i_load,
    input  wire                 i_clr_valid,
    input  wire [          3:0] i_clr_word,
    input  wire [         15:0] i_clr_data,
    input  wire                 i_mask_ready,
    input  wire [     N_CH-1:0] i_mask_new,
    output wire                 o_mask_take,
    output wire [     N_CH-1:0] o_auto_mask,
    output wire [N_CH/16-1:0]   o_repair
);

  localparam N_WORDS = N_CH / 16;

  // -------------------------------------------------------------------------
  // Clear marks
  // -------------------------------------------------------------------------
  wire [N_CH-1:0] marks;
  reg  [N_CH-1:0] pending_reg;

  genvar word;
  generate
    for (word = 0; word < N_WORDS; word = word + 1) begin : g_marks
      localparam [3:0] WORD_ID = word;

      assign marks[16*word+:16] = (i_clr_valid && (i_clr_word == WORD_ID)) ? i_clr_data : 16'd0;
    end
  endgenerate

  // A load restarts the marks with those of a write completing in its cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg <= {N_CH{1'b0}};
    end else if (i_load) begin
      pending_reg <= marks;
    end else begin
      pending_reg <= pending_reg | marks;
    end
  end

  // -------------------------------------------------------------------------
  // Boundary update
  // -------------------------------------------------------------------------
  // Only the bits a clear or a new mask touches load. Every other bit keeps
  // its copy's own vote, which is the same (vote & ~pending) | new value
  // without a voter shared by the three copies.
  wire [N_CH-1:0] new_bits;
  wire [N_CH-1:0] load;

  assign o_mask_take = i_load && i_mask_ready;
  assign new_bits    = o_mask_take ? i_mask_new : {N_CH{1'b0}};
  assign load        = {N_CH{i_load}} & (pending_reg | new_bits);

  // -------------------------------------------------------------------------
  // Copies and vote
  // -------------------------------------------------------------------------
  wire [N_CH-1:0] copy_a;
  wire [N_CH-1:0] copy_b;
  wire [N_CH-1:0] copy_c;
  wire [N_CH-1:0] differ;

  (* keep_hierarchy = "yes" *)
  ctc_cfg_tmr_copy #(
      .WIDTH      (N_CH),
      .RESET_VALUE({N_CH{1'b0}})
  ) u_am_copy_a (
      .clk      (clk),
      .rst_n    (rst_n),
      .i_other_a(copy_b),
      .i_other_b(copy_c),
      .i_load   (load),
      .i_shadow (new_bits),
      .o_copy   (copy_a)
  );

  (* keep_hierarchy = "yes" *)
  ctc_cfg_tmr_copy #(
      .WIDTH      (N_CH),
      .RESET_VALUE({N_CH{1'b0}})
  ) u_am_copy_b (
      .clk      (clk),
      .rst_n    (rst_n),
      .i_other_a(copy_c),
      .i_other_b(copy_a),
      .i_load   (load),
      .i_shadow (new_bits),
      .o_copy   (copy_b)
  );

  (* keep_hierarchy = "yes" *)
  ctc_cfg_tmr_copy #(
      .WIDTH      (N_CH),
      .RESET_VALUE({N_CH{1'b0}})
  ) u_am_copy_c (
      .clk      (clk),
      .rst_n    (rst_n),
      .i_other_a(copy_a),
      .i_other_b(copy_b),
      .i_load   (load),
      .i_shadow (new_bits),
      .o_copy   (copy_c)
  );

  ctc_cfg_vote #(
      .WIDTH(N_CH)
  ) u_vote (
      .i_copy_a(copy_a),
      .i_copy_b(copy_b),
      .i_copy_c(copy_c),
      .o_vote  (o_auto_mask),
      .o_differ(differ)
  );

  // -------------------------------------------------------------------------
  // Repairs per 16-bit register
  // -------------------------------------------------------------------------
  generate
    for (word = 0; word < N_WORDS; word = word + 1) begin : g_repair
      assign o_repair[word] = |differ[16*word+:16];
    end
  endgenerate

endmodule

// =============================================================================
// ctc_cfg_automask_sva.sv : automatic mask checker bound into ctc_cfg_automask
// =============================================================================
`include "ctc_defs.vh"

module ctc_cfg_automask_sva #(
    parameter N_CH = 256
) (
    input wire                 clk,
    input wire                 rst_n,
    input wire                 i_load,
    input wire                 i_clr_valid,
    input wire [          3:0] i_clr_word,
    input wire [         15:0] i_clr_data,
    input wire                 i_mask_ready,
    input wire [     N_CH-1:0] i_mask_new,
    input wire                 o_mask_take,
    input wire [     N_CH-1:0] o_auto_mask,
    input wire [N_CH/16-1:0]   o_repair,

    // Internals
    input wire [N_CH-1:0] copy_a,
    input wire [N_CH-1:0] copy_b,
    input wire [N_CH-1:0] copy_c
);

  localparam WORDS = N_CH / 16;

  // ---------------------------------------------------------------------------
  // Own record of the waiting clears
  // ---------------------------------------------------------------------------
  logic [N_CH-1:0] marks;
  logic [N_CH-1:0] pending;
  logic [N_CH-1:0] loaded;
  logic [N_CH-1:0] differ;

  always_comb begin
    marks = '0;
    for (int word = 0; word < WORDS; word++) begin
      if (i_clr_valid && i_clr_word == word) marks[16*word+:16] = i_clr_data;
    end
    loaded = (o_auto_mask & ~pending) | (i_mask_ready ? i_mask_new : '0);
    differ = (copy_a ^ o_auto_mask) | (copy_b ^ o_auto_mask) | (copy_c ^ o_auto_mask);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= '0;
    end else if (i_load) begin
      pending <= marks;
    end else begin
      pending <= pending | marks;
    end
  end

  // ---------------------------------------------------------------------------
  // Previous cycle
  // ---------------------------------------------------------------------------
  logic            checking;
  logic            load_prev;
  logic [N_CH-1:0] mask_prev;
  logic [N_CH-1:0] target;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      checking <= 1'b0;
    end else begin
      checking <= 1'b1;
    end
    load_prev <= i_load;
    mask_prev <= o_auto_mask;
    target    <= i_load ? loaded : o_auto_mask;
  end

  // A testbench may flip bits of the copies between two clock edges, so a
  // copy may stray from the value written, but never two copies in one bit
  wire [N_CH-1:0] stray_a = copy_a ^ target;
  wire [N_CH-1:0] stray_b = copy_b ^ target;
  wire [N_CH-1:0] stray_c = copy_c ^ target;
  wire [N_CH-1:0] outvoted = (stray_a & stray_b) | (stray_a & stray_c) | (stray_b & stray_c);

  // ---------------------------------------------------------------------------
  // Take and repair flags
  // ---------------------------------------------------------------------------
  a_take :
  assert property (@(posedge clk) disable iff (!rst_n) o_mask_take == (i_load && i_mask_ready))
  else $error("ctc_cfg_automask: take %0b with load %0b and ready %0b", o_mask_take, i_load, i_mask_ready);

  genvar word;
  generate
    for (word = 0; word < WORDS; word = word + 1) begin : g_word
      a_repair :
      assert property (@(posedge clk) disable iff (!rst_n) o_repair[word] == |differ[16*word+:16])
      else $error("ctc_cfg_automask: repair flag of word %0d wrong", word);
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // AUTO_MASK moves only in a load cycle
  // ---------------------------------------------------------------------------
  a_reset :
  assert property (@(posedge clk) disable iff (!rst_n) !checking |-> o_auto_mask == '0)
  else $error("ctc_cfg_automask: AUTO_MASK not cleared by reset");

  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n) checking && !load_prev |-> o_auto_mask == mask_prev)
  else $error("ctc_cfg_automask: AUTO_MASK changed outside a load cycle");

  a_load :
  assert property (@(posedge clk) disable iff (!rst_n) checking && load_prev |-> o_auto_mask == target)
  else $error("ctc_cfg_automask: AUTO_MASK loaded %h, expected %h", $sampled(o_auto_mask), $sampled(target));

  a_copies :
  assert property (@(posedge clk) disable iff (!rst_n) checking |-> outvoted == '0)
  else $error("ctc_cfg_automask: two copies differ from the value written in bits %h", $sampled(outvoted));

endmodule

bind ctc_cfg_automask ctc_cfg_automask_sva #(
    .N_CH(N_CH)
) u_ctc_cfg_automask_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .i_load      (i_load),
    .i_clr_valid (i_clr_valid),
    .i_clr_word  (i_clr_word),
    .i_clr_data  (i_clr_data),
    .i_mask_ready(i_mask_ready),
    .i_mask_new  (i_mask_new),
    .o_mask_take (o_mask_take),
    .o_auto_mask (o_auto_mask),
    .o_repair    (o_repair),
    .copy_a      (u_am_copy_a.o_copy),
    .copy_b      (u_am_copy_b.o_copy),
    .copy_c      (u_am_copy_c.o_copy)
);

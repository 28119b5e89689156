// ===========================================================================
// ctc_cfg_tmr_copy.v : one copy of the triplicated active configuration
// ===========================================================================

module ctc_cfg_tmr_copy #(
    parameter             WIDTH       = 8,
    parameter [WIDTH-1:0] RESET_VALUE = {WIDTH{1'b0}}
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [WIDTH-1:0] i_other_a,
    input  wire [WIDTH-1:0] i_other_b,
    input  wire [WIDTH-1:0] i_load,
    input  wire [WIDTH-1:0] i_shadow,
    output wire [WIDTH-1:0] o_copy
);

  (* keep = "true" *)reg  [WIDTH-1:0] copy_reg;

  wire [WIDTH-1:0] vote;
  wire [WIDTH-1:0] copy_next;

  // Own voter, so that no voter is shared between the copies
  assign vote      = (copy_reg & i_other_a) | (copy_reg & i_other_b) | (i_other_a & i_other_b);
  assign copy_next = (i_load & i_shadow) | (~i_load & vote);

  always @(posedge clk) begin
    if (!rst_n) begin
      copy_reg <= RESET_VALUE;
    end else begin
      copy_reg <= copy_next;
    end
  end

  assign o_copy = copy_reg;

endmodule

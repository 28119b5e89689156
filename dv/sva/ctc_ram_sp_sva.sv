// =============================================================================
// ctc_ram_sp_sva.sv : checker bound into ctc_ram_sp
// =============================================================================

module ctc_ram_sp_sva #(
    parameter WIDTH  = 32,
    parameter DEPTH  = 64,
    parameter ADDR_W = 6
) (
    input wire              clk,
    input wire              i_en,
    input wire              i_we,
    input wire [ADDR_W-1:0] i_addr,
    input wire [ WIDTH-1:0] o_rdata
);

  // Access control
  a_control_known :
  assert property (@(posedge clk) i_en |-> !$isunknown({i_we, i_addr}))
  else $error("ctc_ram_sp: unknown i_we or i_addr while enabled");

  a_address_range :
  assert property (@(posedge clk) i_en |-> i_addr < DEPTH)
  else $error("ctc_ram_sp: i_addr %0d beyond depth %0d", i_addr, DEPTH);

  // Read data hold
  a_rdata_hold :
  assert property (@(posedge clk) !$isunknown(o_rdata) && !(i_en && !i_we) |=> $stable(o_rdata))
  else $error("ctc_ram_sp: o_rdata changed without a read");

endmodule

bind ctc_ram_sp ctc_ram_sp_sva #(
    .WIDTH (WIDTH),
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_ctc_ram_sp_sva (
    .clk    (clk),
    .i_en   (i_en),
    .i_we   (i_we),
    .i_addr (i_addr),
    .o_rdata(o_rdata)
);

// =============================================================================
// ctc_ram_1r1w_sva.sv : checker bound into ctc_ram_1r1w
// =============================================================================

module ctc_ram_1r1w_sva #(
    parameter WIDTH  = 32,
    parameter DEPTH  = 64,
    parameter ADDR_W = 6
) (
    input wire              clk,
    input wire              i_we,
    input wire [ADDR_W-1:0] i_waddr,
    input wire              i_re,
    input wire [ADDR_W-1:0] i_raddr,
    input wire [ WIDTH-1:0] o_rdata
);

  // Write port
  a_write_address :
  assert property (@(posedge clk) i_we |-> !$isunknown(i_waddr) && i_waddr < DEPTH)
  else $error("ctc_ram_1r1w: bad i_waddr %h while writing", i_waddr);

  // Read port
  a_read_address :
  assert property (@(posedge clk) i_re |-> !$isunknown(i_raddr) && i_raddr < DEPTH)
  else $error("ctc_ram_1r1w: bad i_raddr %h while reading", i_raddr);

  // Read data hold
  a_rdata_hold :
  assert property (@(posedge clk) !$isunknown(o_rdata) && !i_re |=> $stable(o_rdata))
  else $error("ctc_ram_1r1w: o_rdata changed without a read");

endmodule

bind ctc_ram_1r1w ctc_ram_1r1w_sva #(
    .WIDTH (WIDTH),
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_ctc_ram_1r1w_sva (
    .clk    (clk),
    .i_we   (i_we),
    .i_waddr(i_waddr),
    .i_re   (i_re),
    .i_raddr(i_raddr),
    .o_rdata(o_rdata)
);

// ===========================================================================
// ctc_tb_if.sv : testbench view of the block's ports
// ===========================================================================
// Widths are those of the largest build; the top connects the low bits.
interface ctc_tb_if (
    input logic clk
);
  logic          rst_n;
  logic          bc_strobe;
  logic [1023:0] samples;
  logic          fcmd_valid;
  logic [15:0]   fcmd_frame;
  logic [6:0]    i2c_addr;
  logic          scl;
  logic          sda_drive_low;
  logic          sda_oe;
  logic          trig_valid;
  logic [11:0]   trig_bcid;
  logic [2:0]    trig_count;
  logic [23:0]   trig_strip;
  logic [15:0]   trig_layers;
  logic          trig_overflow;
  logic [31:0]   data;
  logic          data_valid;
  logic          data_last;
  logic          data_ready;
  logic          busy;
  logic [63:0]   tp_samples;
endinterface

// ===========================================================================
// ctc_tb_if.sv : testbench view of the block's ports
// ===========================================================================
// Widths are those of the largest build; the top connects the low bits.
interface ctc_tb_if (
    input logic clk
);
  logic          rst_n = 1'b0;
  logic          bc_strobe;
  logic [1023:0] samples;
  logic          fcmd_valid;
  logic [15:0]   fcmd_frame;
  logic          fcmd_b_valid = 1'b0;
  logic [15:0]   fcmd_b_frame = 16'h0;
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

  // Descriptor handshakes of the derandomizer and the packer inside the
  // top, present only where the testbench top wires them
  logic          handshakes_wired = 1'b0;
  logic          desc_valid;
  logic          desc_ready;
  logic          pkt_valid;
  logic          pkt_ready;

  // Bit flip in the level-1 storage, applied by the testbench top
  logic          flip_request;
  int            flip_slot;
  int            flip_bit;

  // Bit flip in the configuration: 0 shadow, 1 to 3 the active copies
  logic          cfg_flip_request;
  int            cfg_flip_target;
  int            cfg_flip_bit;

  // Active copy A of the configuration vector, copied on request, and its
  // width
  logic          cfg_copy_request = 1'b0;
  logic [4095:0] cfg_copy_a;
  int            cfg_copy_width;

  // Bit flip in one copy of the latched gap settings (0 to 2 for copies A
  // to C), with the three copies read before it, just after it and one
  // rising edge later
  logic              gap_flip_request;
  int                gap_flip_copy;
  int                gap_flip_bit;
  logic [2:0][255:0] gap_before;
  logic [2:0][255:0] gap_landed;
  logic [2:0][255:0] gap_repaired;
  int                gap_copy_width;

  // Bit flip in one AUTO_MASK copy (0 to 2 for copies A to C), with the
  // three copies read before it, just after it and one rising edge later
  logic              am_flip_request;
  int                am_flip_copy;
  int                am_flip_bit;
  logic [2:0][255:0] am_before;
  logic [2:0][255:0] am_landed;
  logic [2:0][255:0] am_repaired;
endinterface

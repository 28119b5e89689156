// ===========================================================================
// ctc_i2c_master.svh : bit-level open-drain I2C master
// ===========================================================================
class ctc_clock_count;
  longint cycle;
endclass

class ctc_i2c_master;
  virtual ctc_tb_if vif;
  ctc_clock_count   clock;
  ctc_model         model;
  int               scl_low;
  int               scl_high;
  int               data_hold;
  bit [6:0]         address;
  int               nacks;
  bit               busy;
  longint           done_cycle;

  function new(virtual ctc_tb_if vif, ctc_clock_count clock, ctc_model model);
    this.vif   = vif;
    this.clock = clock;
    this.model = model;
    // SCL at 1 MHz with the least low time of Fast-mode Plus (0.5 us), which
    // the target needs because it moves SDA 0.32 us after SCL falls. The
    // master moves SDA as late, inside the bus's 0.3 us hold.
    scl_low    = 201;
    scl_high   = 200;
    data_hold  = 130;
    address    = 7'h2A;
  endfunction

  function void idle();
    vif.scl           = 1'b1;
    vif.sda_drive_low = 1'b0;
  endfunction

  task automatic wait_cycles(int n);
    repeat (n) @(negedge vif.clk);
  endtask

  function bit sda();
    return !(vif.sda_drive_low || vif.sda_oe);
  endfunction

  // -------------------------------------------------------------------------
  // Bits and conditions
  // -------------------------------------------------------------------------
  // Hold the idle bus for four cycles out of reset before SDA falls, because
  // the target's filters restart low and need four high samples
  task automatic start();
    int high;
    high = 0;
    while (high < 4) begin
      @(posedge vif.clk);
      high = (vif.rst_n === 1'b1) ? high + 1 : 0;
    end
    @(negedge vif.clk);
    vif.sda_drive_low = 1'b1;
    wait_cycles(scl_high);
    vif.scl = 1'b0;
  endtask

  task automatic repeated_start();
    wait_cycles(data_hold);
    vif.sda_drive_low = 1'b0;
    wait_cycles(scl_low - data_hold);
    vif.scl = 1'b1;
    wait_cycles(scl_high);
    vif.sda_drive_low = 1'b1;
    wait_cycles(scl_high);
    vif.scl = 1'b0;
  endtask

  // The bus stays free for one low time after the STOP
  task automatic stop();
    wait_cycles(data_hold);
    vif.sda_drive_low = 1'b1;
    wait_cycles(scl_low - data_hold);
    vif.scl = 1'b1;
    wait_cycles(scl_high);
    vif.sda_drive_low = 1'b0;
    wait_cycles(scl_low);
  endtask

  task automatic send_bit(bit b);
    wait_cycles(data_hold);
    vif.sda_drive_low = !b;
    wait_cycles(scl_low - data_hold);
    vif.scl = 1'b1;
    wait_cycles(scl_high);
    vif.scl = 1'b0;
  endtask

  // SDA is taken in the cycle SCL rises, so a late target is seen
  task automatic receive_bit(output bit b);
    wait_cycles(data_hold);
    vif.sda_drive_low = 1'b0;
    wait_cycles(scl_low - data_hold);
    b = sda();
    vif.scl = 1'b1;
    wait_cycles(scl_high);
    vif.scl = 1'b0;
  endtask

  function int period();
    return scl_low + scl_high;
  endfunction

  task automatic write_byte(bit [7:0] value, output bit ack);
    bit b;
    for (int i = 7; i >= 0; i--) send_bit(value[i]);
    receive_bit(b);
    ack = !b;
  endtask

  task automatic read_byte(bit ack, output bit [7:0] value);
    bit b;
    for (int i = 7; i >= 0; i--) begin
      receive_bit(b);
      value[i] = b;
    end
    send_bit(!ack);
  endtask

  // Cycles from a call of a one-word write at a falling clock edge, out of
  // reset, to the port cycle in which the write completes: the idle wait,
  // the start, four bytes with their acknowledges and eight data bits to the
  // SCL fall, then the target's completion delay
  function int done_delay();
    return 5 + scl_high + (4 * 9 + 8) * period() + I2C_DONE_CYCLES;
  endfunction

  // Cycles of a write of the given number of words, STOP and bus free time
  // included
  function int write_cycles(int words);
    return 5 + scl_high + (3 * 9 + 18 * words) * period() + 2 * scl_low + scl_high;
  endfunction

  // -------------------------------------------------------------------------
  // Transactions
  // -------------------------------------------------------------------------
  // Writes words from the pointer on; each word is reported to the model in
  // the cycle it completes.
  task automatic write(bit [15:0] pointer, bit [15:0] data[$], output bit ok);
    bit ack;
    busy = 1;
    ok = 1;
    start();
    write_byte({address, 1'b0}, ack);
    ok &= ack;
    if (ack) begin
      write_byte(pointer[15:8], ack);
      ok &= ack;
      write_byte(pointer[7:0], ack);
      ok &= ack;
      foreach (data[i]) begin
        longint lo, hi;
        write_byte(data[i][15:8], ack);
        ok &= ack;
        for (int k = 7; k >= 0; k--) send_bit(data[i][k]);
        // SCL fell for the port cycle after this clock edge
        lo = clock.cycle + 1 + I2C_DONE_CYCLES;
        hi = lo;
        done_cycle = lo;
        // The model hears of the word in its completion cycle rather than
        // after the acknowledge, because a boundary can pass in between
        fork
          begin
            while (clock.cycle < lo) @(negedge vif.clk);
            if (ok) model.i2c_write(pointer + i, data[i], lo, hi);
          end
          begin
            bit b;
            receive_bit(b);
            ack = !b;
          end
        join
        ok &= ack;
      end
    end
    stop();
    if (!ok) nacks++;
    busy = 0;
  endtask

  task automatic read(bit [15:0] pointer, int count, output bit [15:0] data[$], output bit ok);
    bit ack;
    bit [7:0] high, low;
    busy = 1;
    ok = 1;
    data.delete();
    start();
    write_byte({address, 1'b0}, ack);
    ok &= ack;
    write_byte(pointer[15:8], ack);
    ok &= ack;
    write_byte(pointer[7:0], ack);
    ok &= ack;
    repeated_start();
    write_byte({address, 1'b1}, ack);
    ok &= ack;
    for (int i = 0; i < count; i++) begin
      read_byte(1'b1, high);
      read_byte(i < count - 1, low);
      data.push_back({high, low});
    end
    stop();
    if (!ok) nacks++;
    busy = 0;
  endtask

  // An address phase alone, to see whether the target answers
  task automatic probe(bit [6:0] target, output bit ack);
    busy = 1;
    start();
    write_byte({target, 1'b0}, ack);
    stop();
    busy = 0;
  endtask
endclass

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
  int               target_low;
  int               scl_high;
  int               data_hold;
  bit               target_turn;
  bit [6:0]         address;
  int               nacks;
  bit               busy;
  longint           done_cycle;

  function new(virtual ctc_tb_if vif, ctc_clock_count clock, ctc_model model);
    this.vif   = vif;
    this.clock = clock;
    this.model = model;
    // The target moves SDA in port cycle F + 128, so SCL stays low for
    // target_low in every bit it drives and in the bit after, where it lets
    // SDA go. The other bits run at the target's filter pace.
    scl_low    = 50;
    target_low = 140;
    scl_high   = 50;
    data_hold  = 25;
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
    target_turn = 0;
  endtask

  // Low time of the next bit, long while the target still moves SDA
  function int next_low();
    return target_turn ? target_low : scl_low;
  endfunction

  task automatic repeated_start();
    int low;
    low = next_low();
    target_turn = 0;
    wait_cycles(data_hold);
    vif.sda_drive_low = 1'b0;
    wait_cycles(low - data_hold);
    vif.scl = 1'b1;
    wait_cycles(scl_high);
    vif.sda_drive_low = 1'b1;
    wait_cycles(scl_high);
    vif.scl = 1'b0;
  endtask

  // The bus stays free for one low time after the STOP
  task automatic stop();
    int low;
    low = next_low();
    target_turn = 0;
    wait_cycles(data_hold);
    vif.sda_drive_low = 1'b1;
    wait_cycles(low - data_hold);
    vif.scl = 1'b1;
    wait_cycles(scl_high);
    vif.sda_drive_low = 1'b0;
    wait_cycles(scl_low);
  endtask

  // SDA moves data_hold after the SCL fall and is taken as SCL rises, so a
  // late target is seen
  task automatic clock_bit(bit level, int low, output bit b);
    wait_cycles(data_hold);
    vif.sda_drive_low = !level;
    wait_cycles(low - data_hold);
    b = sda();
    vif.scl = 1'b1;
    wait_cycles(scl_high);
    vif.scl = 1'b0;
  endtask

  task automatic send_bit(bit value);
    bit b;
    clock_bit(value, next_low(), b);
    target_turn = 0;
  endtask

  task automatic receive_bit(output bit b);
    clock_bit(1'b1, target_low, b);
    target_turn = 1;
  endtask

  // An acknowledge after a read byte is short, because SDA pulled low by the
  // master reads low whether or not the target has let go of it yet. A NACK
  // waits for the target to let go.
  task automatic master_ack(bit ack);
    bit b;
    clock_bit(!ack, ack ? scl_low : next_low(), b);
    target_turn = 0;
  endtask

  function int short_bit();
    return scl_low + scl_high;
  endfunction

  function int long_bit();
    return target_low + scl_high;
  endfunction

  // A written byte with its acknowledge, after a START and after an
  // acknowledge
  function int first_byte_cycles();
    return 8 * short_bit() + long_bit();
  endfunction

  function int byte_cycles();
    return 2 * long_bit() + 7 * short_bit();
  endfunction

  // Least cycles of a read word, both master acknowledges short
  function int read_word_cycles();
    return 16 * long_bit() + 2 * short_bit();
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
    master_ack(ack);
  endtask

  // Cycles from a call of a one-word write at a falling clock edge, out of
  // reset, to the port cycle in which the write completes: the idle wait,
  // the start, four bytes with their acknowledges and eight data bits to the
  // SCL fall, then the target's completion delay
  function int done_delay();
    return 5 + scl_high + first_byte_cycles() + 3 * byte_cycles() + long_bit() + 7 * short_bit() +
        I2C_DONE_CYCLES;
  endfunction

  // Cycles of a write of the given number of words, STOP and bus free time
  // included
  function int write_cycles(int words);
    return 5 + scl_high + first_byte_cycles() + (2 + 2 * words) * byte_cycles() + long_bit() + scl_low;
  endfunction

  // Cycles of an address byte clocked from SCL high, with its acknowledge
  // and the STOP
  function int probe_cycles();
    return scl_high + first_byte_cycles() + long_bit() + scl_low;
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

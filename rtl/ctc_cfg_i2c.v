// ===========================================================================
// ctc_cfg_i2c.v : I2C target with 16-bit pointer and data
// ===========================================================================

module ctc_cfg_i2c (
    input wire clk,
    input wire rst_n,

    // Bus pins
    input  wire [6:0] i_addr,
    input  wire       i_scl,
    input  wire       i_sda,
    output wire       o_sda_oe,

    // Register writes
    output wire        m_wr_valid,
    output wire [15:0] m_wr_addr,
    output wire [15:0] m_wr_data,

    // Register reads
    output wire        m_rd_valid,
    output wire [15:0] m_rd_addr,
    input  wire        s_rd_valid,
    input  wire [15:0] s_rd_data
);

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_ADDR = 3'd1;
  localparam [2:0] ST_ACK = 3'd2;
  localparam [2:0] ST_RX = 3'd3;
  localparam [2:0] ST_TX = 3'd4;
  localparam [2:0] ST_RACK = 3'd5;

  // Cycles from the filtered SCL fall to the SDA change
  localparam [6:0] HOLD_CYCLES = 7'd121;

  localparam [1:0] BYTE_POINTER_HIGH = 2'd0;
  localparam [1:0] BYTE_POINTER_LOW = 2'd1;
  localparam [1:0] BYTE_DATA_HIGH = 2'd2;
  localparam [1:0] BYTE_DATA_LOW = 2'd3;

  // -------------------------------------------------------------------------
  // Synchronizer and glitch filter
  // -------------------------------------------------------------------------
  wire [1:0] pins_sync;
  wire       scl_sync;
  wire       sda_sync;

  ctc_sync #(
      .WIDTH      (2),
      .RESET_VALUE(2'b00)
  ) u_sync (
      .clk    (clk),
      .rst_n  (rst_n),
      .i_async({i_scl, i_sda}),
      .o_sync (pins_sync)
  );

  assign scl_sync = pins_sync[1];
  assign sda_sync = pins_sync[0];

  reg [2:0] scl_history_reg;
  reg [2:0] sda_history_reg;
  reg       scl_level_reg;
  reg       sda_level_reg;
  reg [1:0] sda_delay_reg;
  reg       scl_prev_reg;
  reg       sda_prev_reg;

  // Every stage restarts low. A START then needs both lines seen high after
  // reset, so a bus held with SCL high and SDA low across reset is no START.
  always @(posedge clk) begin
    if (!rst_n) begin
      scl_history_reg <= 3'b000;
      sda_history_reg <= 3'b000;
      scl_level_reg   <= 1'b0;
      sda_level_reg   <= 1'b0;
    end else begin
      scl_history_reg <= {scl_history_reg[1:0], scl_sync};
      sda_history_reg <= {sda_history_reg[1:0], sda_sync};
      if (scl_sync && (&scl_history_reg)) begin
        scl_level_reg <= 1'b1;
      end else if (!scl_sync && !(|scl_history_reg)) begin
        scl_level_reg <= 1'b0;
      end
      if (sda_sync && (&sda_history_reg)) begin
        sda_level_reg <= 1'b1;
      end else if (!sda_sync && !(|sda_history_reg)) begin
        sda_level_reg <= 1'b0;
      end
    end
  end

  // SDA is delayed two cycles behind SCL. A master may move SDA in the same
  // cycle as SCL falls, and the synchronizers can split that by one cycle,
  // which would otherwise read as a START or STOP.
  always @(posedge clk) begin
    if (!rst_n) begin
      sda_delay_reg <= 2'b00;
      scl_prev_reg  <= 1'b0;
      sda_prev_reg  <= 1'b0;
    end else begin
      sda_delay_reg <= {sda_delay_reg[0], sda_level_reg};
      scl_prev_reg  <= scl_level_reg;
      sda_prev_reg  <= sda_delay_reg[1];
    end
  end

  // -------------------------------------------------------------------------
  // Bus events
  // -------------------------------------------------------------------------
  wire sda_line;
  wire scl_rise;
  wire scl_fall;
  wire bus_start;
  wire bus_stop;

  assign sda_line  = sda_delay_reg[1];
  assign scl_rise  = scl_level_reg && !scl_prev_reg;
  assign scl_fall  = !scl_level_reg && scl_prev_reg;
  assign bus_start = scl_level_reg && scl_prev_reg && sda_prev_reg && !sda_line;
  assign bus_stop  = scl_level_reg && scl_prev_reg && !sda_prev_reg && sda_line;

  // -------------------------------------------------------------------------
  // Transaction state
  // -------------------------------------------------------------------------
  reg  [ 2:0] state_reg;
  reg  [ 2:0] state_next;
  reg  [ 3:0] bit_count_reg;
  reg  [ 3:0] bit_count_next;
  reg  [ 7:0] shift_reg;
  reg  [ 7:0] shift_next;
  reg         read_mode_reg;
  reg         read_mode_next;
  reg  [ 1:0] byte_index_reg;
  reg  [ 1:0] byte_index_next;
  reg  [15:0] pointer_reg;
  reg  [15:0] pointer_next;
  reg  [ 7:0] pointer_high_reg;
  reg  [ 7:0] pointer_high_next;
  reg  [ 7:0] data_high_reg;
  reg  [ 7:0] data_high_next;
  reg  [15:0] tx_word_reg;
  reg  [15:0] tx_word_next;
  reg  [ 7:0] tx_shift_reg;
  reg  [ 7:0] tx_shift_next;
  reg         tx_low_reg;
  reg         tx_low_next;
  reg         master_ack_reg;
  reg         master_ack_next;
  reg         sda_drive_reg;
  reg         sda_drive_next;
  reg         wr_valid_reg;
  reg         wr_valid_next;
  reg  [15:0] wr_addr_reg;
  reg  [15:0] wr_addr_next;
  reg  [15:0] wr_data_reg;
  reg  [15:0] wr_data_next;
  reg         rd_valid_reg;
  reg         rd_valid_next;
  reg  [15:0] rd_addr_reg;
  reg  [15:0] rd_addr_next;
  reg  [15:0] prefetch_reg;

  wire [15:0] pointer_inc;

  assign pointer_inc = pointer_reg + 16'd1;

  always @* begin
    state_next        = state_reg;
    bit_count_next    = bit_count_reg;
    shift_next        = shift_reg;
    read_mode_next    = read_mode_reg;
    byte_index_next   = byte_index_reg;
    pointer_next      = pointer_reg;
    pointer_high_next = pointer_high_reg;
    data_high_next    = data_high_reg;
    tx_word_next      = tx_word_reg;
    tx_shift_next     = tx_shift_reg;
    tx_low_next       = tx_low_reg;
    master_ack_next   = master_ack_reg;
    sda_drive_next    = sda_drive_reg;
    wr_valid_next     = 1'b0;
    wr_addr_next      = wr_addr_reg;
    wr_data_next      = wr_data_reg;
    rd_valid_next     = 1'b0;
    rd_addr_next      = rd_addr_reg;

    if (bus_start) begin
      state_next      = ST_ADDR;
      bit_count_next  = 4'd0;
      byte_index_next = BYTE_POINTER_HIGH;
      sda_drive_next  = 1'b0;
    end else if (bus_stop) begin
      state_next     = ST_IDLE;
      sda_drive_next = 1'b0;
    end else begin
      case (state_reg)
        // Address byte
        ST_ADDR: begin
          if (scl_rise) begin
            shift_next     = {shift_reg[6:0], sda_line};
            bit_count_next = bit_count_reg + 4'd1;
          end
          if (scl_fall && bit_count_reg == 4'd8) begin
            if (shift_reg[7:1] == i_addr) begin
              state_next     = ST_ACK;
              sda_drive_next = 1'b1;
              read_mode_next = shift_reg[0];
              rd_valid_next  = shift_reg[0];
              rd_addr_next   = pointer_reg;
            end else begin
              state_next = ST_IDLE;
            end
          end
        end

        // Target acknowledge
        ST_ACK: begin
          if (scl_fall) begin
            if (read_mode_reg) begin
              state_next     = ST_TX;
              tx_word_next   = prefetch_reg;
              tx_shift_next  = prefetch_reg[15:8];
              tx_low_next    = 1'b0;
              sda_drive_next = !prefetch_reg[15];
              bit_count_next = 4'd1;
            end else begin
              state_next     = ST_RX;
              sda_drive_next = 1'b0;
              bit_count_next = 4'd0;
            end
          end
        end

        // Pointer and data bytes
        ST_RX: begin
          if (scl_rise) begin
            shift_next     = {shift_reg[6:0], sda_line};
            bit_count_next = bit_count_reg + 4'd1;
          end
          if (scl_fall && bit_count_reg == 4'd8) begin
            state_next     = ST_ACK;
            sda_drive_next = 1'b1;
            bit_count_next = 4'd0;
            case (byte_index_reg)
              BYTE_POINTER_HIGH: begin
                pointer_high_next = shift_reg;
                byte_index_next   = BYTE_POINTER_LOW;
              end
              BYTE_POINTER_LOW: begin
                pointer_next    = {pointer_high_reg, shift_reg};
                byte_index_next = BYTE_DATA_HIGH;
              end
              BYTE_DATA_HIGH: begin
                data_high_next  = shift_reg;
                byte_index_next = BYTE_DATA_LOW;
              end
              default: begin
                wr_valid_next   = 1'b1;
                wr_addr_next    = pointer_reg;
                wr_data_next    = {data_high_reg, shift_reg};
                pointer_next    = pointer_inc;
                byte_index_next = BYTE_DATA_HIGH;
              end
            endcase
          end
        end

        // Read data bytes
        ST_TX: begin
          if (scl_fall) begin
            if (bit_count_reg == 4'd8) begin
              state_next     = ST_RACK;
              sda_drive_next = 1'b0;
              if (tx_low_reg) begin
                pointer_next  = pointer_inc;
                rd_valid_next = 1'b1;
                rd_addr_next  = pointer_inc;
              end
            end else begin
              sda_drive_next = !tx_shift_reg[6];
              tx_shift_next  = {tx_shift_reg[6:0], 1'b0};
              bit_count_next = bit_count_reg + 4'd1;
            end
          end
        end

        // Master acknowledge
        ST_RACK: begin
          if (scl_rise) begin
            master_ack_next = !sda_line;
          end
          if (scl_fall) begin
            if (master_ack_reg) begin
              state_next     = ST_TX;
              bit_count_next = 4'd1;
              if (tx_low_reg) begin
                tx_word_next   = prefetch_reg;
                tx_shift_next  = prefetch_reg[15:8];
                tx_low_next    = 1'b0;
                sda_drive_next = !prefetch_reg[15];
              end else begin
                tx_shift_next  = tx_word_reg[7:0];
                tx_low_next    = 1'b1;
                sda_drive_next = !tx_word_reg[7];
              end
            end else begin
              state_next = ST_IDLE;
            end
          end
        end

        default: begin
          state_next = ST_IDLE;
        end
      endcase
    end
  end

  // -------------------------------------------------------------------------
  // State registers
  // -------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg        <= ST_IDLE;
      bit_count_reg    <= 4'd0;
      shift_reg        <= 8'd0;
      read_mode_reg    <= 1'b0;
      byte_index_reg   <= BYTE_POINTER_HIGH;
      pointer_reg      <= 16'd0;
      pointer_high_reg <= 8'd0;
      data_high_reg    <= 8'd0;
      tx_word_reg      <= 16'd0;
      tx_shift_reg     <= 8'd0;
      tx_low_reg       <= 1'b0;
      master_ack_reg   <= 1'b0;
      sda_drive_reg    <= 1'b0;
      wr_valid_reg     <= 1'b0;
      wr_addr_reg      <= 16'd0;
      wr_data_reg      <= 16'd0;
      rd_valid_reg     <= 1'b0;
      rd_addr_reg      <= 16'd0;
    end else begin
      state_reg        <= state_next;
      bit_count_reg    <= bit_count_next;
      shift_reg        <= shift_next;
      read_mode_reg    <= read_mode_next;
      byte_index_reg   <= byte_index_next;
      pointer_reg      <= pointer_next;
      pointer_high_reg <= pointer_high_next;
      data_high_reg    <= data_high_next;
      tx_word_reg      <= tx_word_next;
      tx_shift_reg     <= tx_shift_next;
      tx_low_reg       <= tx_low_next;
      master_ack_reg   <= master_ack_next;
      sda_drive_reg    <= sda_drive_next;
      wr_valid_reg     <= wr_valid_next;
      wr_addr_reg      <= wr_addr_next;
      wr_data_reg      <= wr_data_next;
      rd_valid_reg     <= rd_valid_next;
      rd_addr_reg      <= rd_addr_next;
    end
  end

  // -------------------------------------------------------------------------
  // SDA hold
  // -------------------------------------------------------------------------
  // Every change waits HOLD_CYCLES after the filtered SCL fall, which puts it
  // 128 cycles (319 ns) after the first cycle that samples SCL low, inside the
  // bus's 300 ns hold and 450 ns valid time. A rise of SCL before the count
  // ends drops the change, so SDA never moves while SCL is high, and the next
  // fall brings the level up to date. A START or STOP releases SDA at once.
  reg [6:0] hold_count_reg;
  reg       sda_oe_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_count_reg <= 7'd0;
      sda_oe_reg     <= 1'b0;
    end else if (bus_start || bus_stop) begin
      hold_count_reg <= 7'd0;
      sda_oe_reg     <= 1'b0;
    end else if (scl_fall) begin
      hold_count_reg <= HOLD_CYCLES;
    end else if (scl_rise) begin
      hold_count_reg <= 7'd0;
    end else if (hold_count_reg != 7'd0) begin
      hold_count_reg <= hold_count_reg - 7'd1;
      if (hold_count_reg == 7'd1) begin
        sda_oe_reg <= sda_drive_reg;
      end
    end
  end

  // Read data waits here until the next byte starts
  always @(posedge clk) begin
    if (!rst_n) begin
      prefetch_reg <= 16'd0;
    end else if (s_rd_valid) begin
      prefetch_reg <= s_rd_data;
    end
  end

  assign o_sda_oe   = sda_oe_reg;
  assign m_wr_valid = wr_valid_reg;
  assign m_wr_addr  = wr_addr_reg;
  assign m_wr_data  = wr_data_reg;
  assign m_rd_valid = rd_valid_reg;
  assign m_rd_addr  = rd_addr_reg;

endmodule

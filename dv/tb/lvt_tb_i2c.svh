  // I2C TRANSFER
  typedef enum int unsigned {
    I2C_BIT0,
    I2C_BIT1,
    I2C_TOKEN_START,
    I2C_TOKEN_RESTART,
    I2C_TOKEN_STOP
  } i2c_token_e;

  typedef enum int unsigned {
    I2C_PLAIN,
    I2C_TEN_READ,  // 10-bit address written, then a repeated START and the read header
    I2C_SECOND,  // repeated START to a second 7-bit address
    I2C_CUT_RESTART,  // repeated START inside a byte
    I2C_CUT_STOP,  // STOP inside a byte
    I2C_FAST  // SCL faster than the decision floor
  } i2c_kind_e;

  localparam bit [4:0] I2cTenPrefix = 5'b11110;

  class lvt_i2c_frame;
    int unsigned error_percent;
    int unsigned pattern_percent;
    bit [7:0] pattern[2];
    int unsigned half_min;
    int unsigned half_max;

    rand bit [1:0] ten_roll;
    rand bit [9:0] address;
    rand bit [6:0] second_address;
    rand bit read;
    rand bit [6:0] kind_roll;
    rand bit [1:0] kind_pick;
    rand bit [2:0] byte_roll;
    rand bit [6:0] nack_roll;
    rand bit [9:0] cut_spot;
    rand bit [7:0] low_roll;
    rand bit [7:0] high_roll;
    rand bit [7:0] idle_roll;
    rand bit [31:0] fill_seed;

    bit ten_bit;
    i2c_kind_e kind;
    int unsigned byte_count;
    int unsigned scl_low;
    int unsigned scl_high;
    int unsigned idle;

    bit [7:0] data[];
    i2c_token_e tokens[$];
    int unsigned fast_half;
    longint unsigned start;

    function bit faulty();
      return kind >= I2C_CUT_RESTART;
    endfunction

    // Plain frames, 10-bit reads and second addresses share the fault-free
    // part of the roll.
    function void post_randomize();
      int unsigned fill;
      int unsigned span;
      ten_bit = ten_roll == 0;
      if (!ten_bit) address[9:7] = 3'b000;
      if (address[6:2] == I2cTenPrefix) address[6] = 1'b0;
      if (second_address[6:2] == I2cTenPrefix) second_address[6] = 1'b0;
      byte_count = byte_roll % 5;
      span = half_max - half_min + 1;
      scl_low = half_min + low_roll % span;
      scl_high = half_min + high_roll % span;
      idle = half_min + idle_roll;
      if (kind_roll % 100 < error_percent) kind = i2c_kind_e'(I2C_CUT_RESTART + kind_pick % 3);
      else if (ten_bit && kind_roll % 3 == 0) kind = I2C_TEN_READ;
      else if (kind_roll % 5 == 1) kind = I2C_SECOND;
      else kind = I2C_PLAIN;
      if (ten_bit) read = (kind == I2C_TEN_READ);
      data = new[byte_count];
      fill = fill_seed;
      foreach (data[i]) begin
        fill = fill * 1103515245 + 12345;
        data[i] = fill[23:16];
        if (i < 2 && (fill % 100) < pattern_percent) data[i] = pattern[i];
      end
      fast_half = 2 + fill_seed[0];
      build();
    endfunction

    function void put_byte(bit [7:0] value, bit ack);
      for (int i = 7; i >= 0; i--) tokens.push_back(value[i] ? I2C_BIT1 : I2C_BIT0);
      tokens.push_back(ack ? I2C_BIT0 : I2C_BIT1);
    endfunction

    function bit ack_of(int unsigned index);
      return ((nack_roll + 29 * index) % 100) >= 15;
    endfunction

    function void build();
      int unsigned cut;
      tokens.delete();
      tokens.push_back(I2C_TOKEN_START);
      if (ten_bit) begin
        put_byte({I2cTenPrefix, address[9:8], (kind == I2C_TEN_READ) ? 1'b0 : read}, 1);
        put_byte(address[7:0], 1);
        if (kind == I2C_TEN_READ) begin
          tokens.push_back(I2C_TOKEN_RESTART);
          put_byte({I2cTenPrefix, address[9:8], 1'b1}, 1);
        end
      end else begin
        put_byte({address[6:0], read}, ack_of(7));
      end
      foreach (data[i]) put_byte(data[i], ack_of(i));
      if (kind == I2C_SECOND) begin
        tokens.push_back(I2C_TOKEN_RESTART);
        put_byte({second_address, !read}, 1);
        if (data.size() > 0) put_byte(data[0] ^ 8'hA5, 0);
      end

      // A cut lands inside a byte, never on its acknowledge
      if (kind == I2C_CUT_RESTART || kind == I2C_CUT_STOP) begin
        cut = cut_spot % (tokens.size() - 1);
        if (cut % 9 == 0) cut++;
        if (cut % 9 == 8) cut--;
        cut++;
        while (tokens.size() > cut) void'(tokens.pop_back());
        if (kind == I2C_CUT_RESTART) begin
          tokens.push_back(I2C_TOKEN_RESTART);
          put_byte({second_address, read}, 1);
        end
      end
      tokens.push_back(I2C_TOKEN_STOP);
    endfunction

    // Data bytes 0 and 1 as the decoder counts them, from the last START or
    // repeated START before the data
    function bit data_pair(output bit [7:0] first, output bit [7:0] second);
      if (faulty() || data.size() < 2) return 0;
      first  = data[0];
      second = data[1];
      return 1;
    endfunction

    function string describe();
      return $sformatf(
          "%s address 0x%0h %s, %0d bytes, %s, SCL %0d/%0d",
          ten_bit ? "10-bit" : "7-bit",
          address,
          read ? "read" : "write",
          data.size(),
          kind.name(),
          scl_low,
          scl_high
      );
    endfunction
  endclass

  // I2C BUS GENERATOR
  // Each bit is a low phase and a high phase of SCL. SDA changes in the
  // middle of the low phase, and START, repeated START and STOP move it in
  // the middle of the high phase.
  class lvt_i2c_gen extends lvt_bus_gen;
    lvt_i2c_frame frame;
    lvt_i2c_frame log[$];
    bit keep_frames;
    bit sda;

    function new(lvt_stimulus stim, lvt_slot_setup setup, int unsigned glitch_n[NumLines]);
      super.new(stim, setup, glitch_n);
      fresh_frame();
    endfunction

    function void fresh_frame();
      frame = new();
      frame.srandom($urandom);
      frame.error_percent = setup.error_percent;
      frame.pattern_percent = setup.pattern_percent;
      frame.pattern = setup.pattern;
      frame.half_min = setup.half_min;
      frame.half_max = setup.half_max;
    endfunction

    virtual function bit idle_level(int unsigned line);
      if (line == LineClock || line == LineData) return 1'b1;
      return stim.last_level(setup.channel[line]) ^ invert(line);
    endfunction

    function void set_sda(longint unsigned at_sample, bit value);
      if (value == sda) return;
      line_put(LineData, at_sample, value);
      sda = value;
    endfunction

    virtual function void next_frame();
      if (frame.randomize() == 0) $fatal(1, "I2C frame draw failed");
    endfunction

    virtual function void emit_frame();
      longint unsigned now;
      int unsigned low;
      int unsigned high;
      next_frame();
      low = (frame.kind == I2C_FAST) ? frame.fast_half : frame.scl_low;
      high = (frame.kind == I2C_FAST) ? frame.fast_half : frame.scl_high;
      frame.start = horizon;
      now = horizon;
      sda = 1'b1;
      foreach (frame.tokens[i]) begin
        case (frame.tokens[i])
          I2C_TOKEN_START: begin
            set_sda(now, 1'b0);
            now = now + high / 2;
            line_put(LineClock, now, 1'b0);
          end
          I2C_TOKEN_RESTART: begin
            set_sda(now + low / 2, 1'b1);
            line_put(LineClock, now + low, 1'b1);
            set_sda(now + low + high / 2, 1'b0);
            line_put(LineClock, now + low + high, 1'b0);
            now = now + low + high;
          end
          I2C_TOKEN_STOP: begin
            set_sda(now + low / 2, 1'b0);
            line_put(LineClock, now + low, 1'b1);
            set_sda(now + low + high / 2, 1'b1);
            now = now + low + high / 2;
          end
          default: begin
            set_sda(now + low / 2, frame.tokens[i] == I2C_BIT1);
            line_put(LineClock, now + low, 1'b1);
            line_put(LineClock, now + low + high, 1'b0);
            now = now + low + high;
          end
        endcase
      end
      horizon = now + frame.idle;
      flush_line(LineClock, horizon);
      flush_line(LineData, horizon);
      if (frame.faulty()) errors_sent++;
      frames_sent++;
      note_frame(PROTO_I2C);
      if (keep_frames) begin
        log.push_back(frame);
        fresh_frame();
      end
    endfunction
  endclass

package can_tb_pkg;
  import lvt_pkg::*;

  // Bit recovery flags a start of frame after ceil(9.5 T) samples of
  // recessive line, which at the exact bit rate of this test is ten
  // recessive decisions.
  localparam int IdleBits = 10;

  typedef enum int {
    FAULT_NONE,
    FAULT_STUFF,
    FAULT_CRC,
    FAULT_CRC_DELIM,
    FAULT_ACK,
    FAULT_ACK_DELIM,
    FAULT_EOF,
    FAULT_OVERLOAD
  } fault_e;

  typedef enum int {
    END_NONE,
    END_CLEAN,
    END_STUFF,
    END_CRC,
    END_FORM,
    END_ACK
  } end_e;

  // FRAME CONTENT, AS SENT OR AS RECEIVED
  typedef struct {
    longint    sof;       // decision index of the start of frame
    bit        extended;
    bit [28:0] id;
    bit        rtr;
    bit [3:0]  dlc;
    bit [7:0]  data[8];
    end_e      ending;
  } frame_t;

  function automatic bit [14:0] crc15(bit bits[$]);
    bit [14:0] crc;
    crc = '0;
    foreach (bits[n]) begin
      bit next;
      next = bits[n] ^ crc[14];
      crc  = {crc[13:0], 1'b0};
      if (next) crc = crc ^ 15'h4599;
    end
    return crc;
  endfunction

  function automatic fe_lane_t field_lane(field_id_e id, bit value, int weight, int width_m1,
                                          bit first, bit last);
    fe_lane_t lane;
    lane = '0;
    lane.valid = 1;
    lane.field = id;
    lane.value = value;
    lane.weight = WeightW'(weight);
    lane.width_m1 = WeightW'(width_m1);
    lane.first = first;
    lane.last = last;
    lane.msb_first = 1;
    return lane;
  endfunction

  // FRAME BUILDER
  // Builds the bus decisions of data and remote frames with CAN 2.0 stuffing
  // and CRC-15, error and overload frames, and the gaps between frames.
  class can_builder;
    bit bus[$];
    frame_t sent[$];
    bit sent_expected[$];  // start of frame after the idle threshold
    bit last_clean;  // last frame taken by a receiver ended without error
    int stuff_after_id;
    int stuff_after_crc;
    int short_gap_after_error;
    int overloads;  // taken frames with a dominant seventh EOF bit
    int gap_count[int];

    function new();
      last_clean = 0;
      stuff_after_id = 0;
      stuff_after_crc = 0;
      short_gap_after_error = 0;
      overloads = 0;
    endfunction

    function void put(bit value, int count = 1);
      repeat (count) bus.push_back(value);
    endfunction

    function int trailing_recessive();
      int count;
      count = 0;
      for (int n = bus.size() - 1; n >= 0 && bus[n]; n--) count++;
      return count;
    endfunction

    // Unstuffed bits from the start of frame to the last CRC bit
    function void frame_bits(frame_t frame, bit r1, bit r0, ref bit bits[$], output int last_id,
                             output int crc_first);
      bit [10:0] base;
      int bytes;
      bits.delete();
      bits.push_back(0);
      base = frame.extended ? frame.id[28:18] : frame.id[10:0];
      for (int k = 10; k >= 0; k--) bits.push_back(base[k]);
      bits.push_back(frame.extended ? 1'b1 : frame.rtr);
      bits.push_back(frame.extended);
      if (frame.extended) begin
        for (int k = 17; k >= 0; k--) bits.push_back(frame.id[k]);
        bits.push_back(frame.rtr);
        bits.push_back(r1);
      end
      last_id = frame.extended ? 31 : 11;
      bits.push_back(r0);
      for (int k = 3; k >= 0; k--) bits.push_back(frame.dlc[k]);
      bytes = frame.rtr ? 0 : (frame.dlc > 8 ? 8 : int'(frame.dlc));
      for (int b = 0; b < bytes; b++) for (int k = 7; k >= 0; k--) bits.push_back(frame.data[b][k]);
      crc_first = bits.size();
    endfunction

    // Stuffed bits, with the index of each stuff bit and the unstuffed bit before it
    function void stuff(bit bits[$], ref bit out[$], ref int stuff_index[$],
                        ref int stuff_source[$]);
      bit run_value;
      int run_length;
      out.delete();
      stuff_index.delete();
      stuff_source.delete();
      run_value  = 0;
      run_length = 0;
      foreach (bits[n]) begin
        out.push_back(bits[n]);
        if (run_length > 0 && bits[n] == run_value) run_length++;
        else begin
          run_value  = bits[n];
          run_length = 1;
        end
        if (run_length == 5) begin
          stuff_index.push_back(out.size());
          stuff_source.push_back(n);
          out.push_back(!run_value);
          run_value  = !run_value;
          run_length = 1;
        end
      end
    endfunction

    function void error_frame(bit short_gap);
      put(0, $urandom_range(6, 12));
      if (short_gap) begin
        put(1, $urandom_range(9, 10));
        short_gap_after_error++;
      end else begin
        put(1, 11 + ($urandom_range(0, 3) == 0 ? $urandom_range(1, 4) : 0));
      end
    endfunction

    // One frame and whatever follows it up to the next start of frame
    function void add_frame(fault_e fault, bit want_stuff_after_id);
      frame_t frame;
      bit bits[$], out[$];
      int stuff_index[$], stuff_source[$];
      int last_id, crc_first, tries;
      bit r1, r0, expected, stuffed_id;
      bit [14:0] crc;

      // content, redrawn until a stuff bit follows the last identifier bit when asked
      tries = 0;
      do begin
        frame.extended = $urandom_range(0, 2) == 0;
        frame.id = 29'($urandom());
        if ($urandom_range(0, 5) == 0) frame.id = $urandom_range(0, 1) ? '0 : '1;
        frame.rtr = $urandom_range(0, 4) == 0;
        frame.dlc = 4'($urandom_range(0, 15));
        for (int b = 0; b < 8; b++) frame.data[b] = 8'($urandom());
        if ($urandom_range(0, 5) == 0) for (int b = 0; b < 8; b++) frame.data[b] = '0;
        if (!frame.extended) frame.id[28:11] = '0;
        r1 = 1'($urandom());
        r0 = 1'($urandom());
        frame_bits(frame, r1, r0, bits, last_id, crc_first);
        crc = crc15(bits);
        for (int k = 14; k >= 0; k--) bits.push_back(crc[k]);
        if (fault == FAULT_CRC) bits[crc_first+$urandom_range(0, 14)] ^= 1'b1;
        stuff(bits, out, stuff_index, stuff_source);
        stuffed_id = 0;
        foreach (stuff_source[s]) if (stuff_source[s] == last_id) stuffed_id = 1;
        tries++;
      end while (want_stuff_after_id && !stuffed_id && tries < 400);
      if (fault == FAULT_STUFF && stuff_index.size() == 0) fault = FAULT_CRC_DELIM;

      // start of frame
      expected = trailing_recessive() >= IdleBits;
      gap_count[trailing_recessive()] = gap_count.exists(trailing_recessive()) ?
          gap_count[trailing_recessive()] + 1 : 1;
      frame.sof = bus.size();
      frame.ending = END_CLEAN;
      if (expected && stuffed_id) stuff_after_id++;
      if (expected && stuff_source.size() > 0 && stuff_source[$] == bits.size() - 1)
        stuff_after_crc++;

      // stuffed part, cut at a stuff bit sent with the wrong value
      if (fault == FAULT_STUFF) begin
        int pick;
        pick = stuff_index[$urandom_range(0, stuff_index.size()-1)];
        for (int n = 0; n < pick; n++) put(out[n]);
        put(!out[pick]);
        frame.ending = END_STUFF;
        error_frame($urandom_range(0, 7) == 0);
      end else begin
        foreach (out[n]) put(out[n]);
        if (fault == FAULT_CRC) begin
          // receivers flag a CRC error after the ACK delimiter
          frame.ending = END_CRC;
          put(1);
          put(1'($urandom()));
          put(1);
          error_frame($urandom_range(0, 7) == 0);
        end else if (fault == FAULT_CRC_DELIM) begin
          put(0);
          frame.ending = END_FORM;
          error_frame(0);
        end else begin
          put(1);
          if (fault == FAULT_ACK) begin
            put(1);
            frame.ending = END_ACK;
            error_frame(0);
          end else begin
            put(0);
            if (fault == FAULT_ACK_DELIM) begin
              put(0);
              frame.ending = END_FORM;
              error_frame(0);
            end else begin
              int bad;
              put(1);
              bad = fault == FAULT_EOF ? $urandom_range(0, 5) : fault == FAULT_OVERLOAD ? 6 : 7;
              for (int k = 0; k < 7 && k <= bad; k++) put(k != bad);
              if (fault == FAULT_EOF) begin
                frame.ending = END_FORM;
                error_frame(0);
              end else if (fault == FAULT_OVERLOAD) begin
                // overload flag, its delimiter and intermission
                put(0, 5);
                put(1, 8 + $urandom_range(1, 4));
              end else begin
                // start of frame in the second or third intermission bit, or later
                int gap;
                gap = $urandom_range(0, 3) != 0 ? $urandom_range(1, 2) : $urandom_range(3, 8);
                if ($urandom_range(0, 40) == 0) gap = 0;
                put(1, gap);
              end
            end
          end
        end
      end

      if (expected) last_clean = frame.ending == END_CLEAN;
      if (expected && fault == FAULT_OVERLOAD) overloads++;
      sent.push_back(frame);
      sent_expected.push_back(expected);
    endfunction
  endclass

  // RECEIVER
  // Destuffs the decisions and names every bit by its index in the unstuffed
  // frame, from the specification's field rules.
  class can_receiver;
    bit     in_frame;
    bit     stuffing;
    bit     run_value;
    int     run_length;
    bit     bits                                                                              [$];
    int     dlc_first;
    int     data_first;
    int     crc_first;
    int     tail;
    frame_t frame;
    frame_t received                                                                          [$];
    longint index;

    function new();
      restart();
      index = 0;
    endfunction

    function void restart();
      in_frame = 0;
    endfunction

    function void close(end_e ending, ref fe_marker_t marker, ref bit marked, input bit abort);
      frame.ending = ending;
      received.push_back(frame);
      in_frame = 0;
      if (abort) begin
        marked = 1;
        marker = '0;
        marker.valid = 1;
        marker.abort = 1;
        marker.field = FIELD_NONE;
      end
    endfunction

    function void step(bit value, bit sof, output fe_lane_t lane, output bit marked,
                       output fe_marker_t marker);
      int n;
      bit ide;
      lane   = '0;
      marked = 0;
      marker = '0;
      index++;

      // hunting
      if (!in_frame) begin
        if (!value && sof) begin
          in_frame   = 1;
          stuffing   = 1;
          run_value  = 0;
          run_length = 1;
          bits.delete();
          bits.push_back(0);
          dlc_first = -1;
          data_first = -1;
          crc_first = -1;
          tail = 0;
          frame.sof = index - 1;
          frame.extended = 0;
          frame.id = '0;
          frame.rtr = 0;
          frame.dlc = '0;
          foreach (frame.data[b]) frame.data[b] = '0;
          frame.ending = END_NONE;
          lane = field_lane(CAN_SOF, 0, 0, 0, 1, 1);
          marked = 1;
          marker.valid = 1;
          marker.frame_start = 1;
          marker.field = FIELD_NONE;
        end
        return;
      end

      // stuff bit
      if (stuffing && run_length == 5) begin
        if (value == run_value) begin
          lane.err_valid = 1;
          lane.err_field = CAN_STUFF_ERR;
          close(END_STUFF, marker, marked, 1);
          return;
        end
        run_value  = value;
        run_length = 1;
        if (crc_first >= 0 && bits.size() == crc_first + 15) stuffing = 0;
        return;
      end

      // unstuffed bit
      if (stuffing) begin
        if (value == run_value) run_length++;
        else begin
          run_value  = value;
          run_length = 1;
        end
        bits.push_back(value);
        n   = bits.size() - 1;
        ide = n > 13 ? bits[13] : 0;
        if (n >= 1 && n <= 11) begin
          lane = field_lane(CAN_ID, value, 29 - n, 28, n == 1, 0);
          frame.id[29-n] = value;
        end else if (n == 13) begin
          lane = field_lane(CAN_IDE, value, 0, 0, 1, 1);
          frame.extended = value;
          if (!value) frame.id = frame.id >> 18;
        end else if (n == 14 && !ide) begin
          lane = field_lane(CAN_RTR, bits[12], 0, 0, 1, 1);
          frame.rtr = bits[12];
          dlc_first = 15;
        end else if (ide && n >= 14 && n <= 31) begin
          lane = field_lane(CAN_ID, value, 31 - n, 28, 0, n == 31);
          frame.id[31-n] = value;
        end else if (ide && n == 32) begin
          lane = field_lane(CAN_RTR, value, 0, 0, 1, 1);
          frame.rtr = value;
        end else if (ide && n == 33) begin
          lane = field_lane(CAN_SRR, bits[12], 0, 0, 1, 1);
        end else if (ide && n == 34) begin
          dlc_first = 35;
        end else if (dlc_first > 0 && n >= dlc_first && n < dlc_first + 4) begin
          int k;
          k = n - dlc_first;
          lane = field_lane(CAN_DLC, value, 3 - k, 3, k == 0, k == 3);
          frame.dlc[3-k] = value;
          if (k == 3) begin
            data_first = n + 1;
            crc_first  = data_first + 8 * (frame.rtr ? 0 : (frame.dlc > 8 ? 8 : int'(frame.dlc)));
          end
        end else if (data_first > 0 && n >= data_first && n < crc_first) begin
          int b, k;
          b = (n - data_first) / 8;
          k = (n - data_first) % 8;
          lane = field_lane(CAN_DATA, value, 7 - k, 7, k == 0, k == 7);
          lane.occurrence = OccW'(b);
          frame.data[b][7-k] = value;
        end else if (crc_first > 0 && n >= crc_first) begin
          int k;
          k = n - crc_first;
          lane = field_lane(CAN_CRC, value, 14 - k, 14, k == 0, k == 14);
          if (k == 14) begin
            bit sent_crc[$];
            bit [14:0] received_crc;
            sent_crc = bits[0:crc_first-1];
            for (int j = 0; j < 15; j++) received_crc[14-j] = bits[crc_first+j];
            stuffing = run_length == 5;
            if (received_crc != crc15(sent_crc)) begin
              lane.err_valid = 1;
              lane.err_field = CAN_CRC_ERR;
              close(END_CRC, marker, marked, 0);
            end
          end
        end
        return;
      end

      // delimiters, acknowledge and end of frame
      if (tail == 0 || tail == 2) begin
        if (!value) begin
          lane.err_valid = 1;
          lane.err_field = CAN_FORM_ERR;
          close(END_FORM, marker, marked, 1);
          return;
        end
      end else if (tail == 1) begin
        lane = field_lane(CAN_ACK, value, 0, 0, 1, 1);
        if (value) begin
          lane.err_valid = 1;
          lane.err_field = CAN_ACK_ERR;
          close(END_ACK, marker, marked, 0);
          return;
        end
      end else begin
        int k;
        k = tail - 3;
        if (!value && k < 6) begin
          lane.err_valid = 1;
          lane.err_field = CAN_FORM_ERR;
          close(END_FORM, marker, marked, 1);
          return;
        end
        lane = field_lane(CAN_EOF, value, 6 - k, 6, k == 0, k == 6);
        if (k == 6) close(END_CLEAN, marker, marked, 0);
      end
      tail++;
    endfunction
  endclass

endpackage

// Reference functions of the self-test, written from the specification.
package bist_tb_pkg;
  import lvt_pkg::*;

  typedef bit [255:0] wide_t;

  // GENERATORS
  function automatic bit [31:0] lfsr_step(bit [31:0] s);
    bit [31:0] next;
    next = s >> 1;
    if (s[0]) next ^= 32'h8020_0003;
    return next;
  endfunction

  function automatic bit [31:0] lfsr_word(bit [31:0] s);
    for (int n = 0; n < 32; n++) s = lfsr_step(s);
    return s;
  endfunction

  function automatic bit [31:0] gen_offset(int unsigned i);
    longint unsigned product;
    product = 64'h9E37_79B9 * longint'(i + 1);
    return product[31:0];
  endfunction

  function automatic bit [31:0] gen_start(bit [31:0] seed, int unsigned i);
    bit [31:0] start;
    start = seed ^ gen_offset(i);
    return (start == 0) ? gen_offset(i) : start;
  endfunction

  // COMPRESSORS
  function automatic wide_t misr_step(wide_t s, wide_t v, int unsigned width);
    wide_t mask;
    wide_t next;
    mask = (wide_t'(1) << width) - 1;
    next = (s << 1) ^ v;
    if (s[width-1]) next ^= wide_t'(8'h1B);
    return next & mask;
  endfunction

  function automatic bit [31:0] signature(wide_t s, int unsigned width);
    bit [31:0] g;
    g = 0;
    for (int k = int'(width) - 1; k >= 0; k--) begin
      bit top;
      top = g[31];
      g = {g[30:0], s[k]};
      if (top) g ^= 32'h04C1_1DB7;
    end
    return g;
  endfunction

  // FIELD GENERATOR TABLES
  function automatic field_id_e table_field(int unsigned entry);
    field_id_e ids[8] = '{UART_DATA, SPI_WORD, I2C_DATA, LIN_PID, CAN_DLC, CAN_CRC, UART_PARITY,
                          SPI_WORD};
    return ids[entry];
  endfunction

  function automatic int unsigned table_width(int unsigned entry);
    int unsigned widths[8] = '{8, 32, 8, 8, 4, 15, 1, 12};
    return widths[entry];
  endfunction

  function automatic bit table_msb(int unsigned entry);
    bit msb[8] = '{0, 1, 1, 0, 1, 1, 0, 0};
    return msb[entry];
  endfunction

  function automatic field_id_e error_id(int unsigned index);
    field_id_e ids[4] = '{UART_FRAME_ERR, CAN_STUFF_ERR, LIN_CHECKSUM_ERR, BITRATE_ERR};
    return ids[index];
  endfunction

  function automatic field_id_e config_field(int unsigned index);
    field_id_e ids[16] = '{UART_DATA, SPI_WORD, I2C_DATA, LIN_PID, CAN_DLC, CAN_CRC,
                           UART_PARITY, SPI_WORD, I2C_START, SPI_CS_ABORT, UART_FRAME_ERR,
                           CAN_STUFF_ERR, LIN_CHECKSUM_ERR, BITRATE_ERR, CAN_ID, I2C_ADDR};
    return ids[index];
  endfunction

  // Open field instance
  typedef struct {
    bit          open;
    int unsigned entry;
    int unsigned occurrence;
    int          weight;
    bit          reference;
    int unsigned ref_cmp;
    bit          ref_b;
  } instance_t;

  // Test comparator as the field generator sees it
  typedef struct {
    bit [31:0]   a;
    bit [31:0]   b;
    int unsigned occurrence;
    bit [3:0]    index;  // X0[7:4]
  } ref_cmp_t;

  // H(n) of the test configurations
  function automatic longint unsigned high_bit(bit [31:0] x, int unsigned n);
    if (x[22] && x[23] && x[29:24] < n) return 64'd1 << x[29:24];
    return 0;
  endfunction

  function automatic bit [31:0] rotate_right(bit [31:0] x, int unsigned n);
    return (x >> n) | (x << (32 - n));
  endfunction

  // Ids of the Field ids table
  function automatic bit known_field(field_id_e id);
    int unsigned ids[] = '{0, 1, 2, 3, 4, 5, 8, 9, 12, 13, 14, 15, 16, 17, 18, 20, 21, 22, 23, 24,
                           25, 26, 27, 28, 32, 33, 34, 35, 36, 37, 38, 39, 40, 41, 42, 43, 44,
                           45, 56, 60, 61, 62, 63};
    foreach (ids[k]) if (int'(id) == ids[k]) return 1'b1;
    return 1'b0;
  endfunction

  // Mask pairs of the deterministic periods, copied from the specification's table
  function automatic bit [63:0] det_masks(int unsigned set, int unsigned item);
    bit [63:0] masks[8][8];
    masks = '{
        '{64'hFFFF_CF73_0000_C101, 64'hFFFF_FFFF_0000_0000, 64'hFFFF_FFFF_0000_0000, 64'hFFFF_C3FB_0000_03F1, 64'hFFFF_CCF3_0000_0001, 64'hFFBF_F3FF_0000_0000, 64'hFFBF_0FFF_0000_0000, 64'hFF93_0FFF_0000_0000},
        '{64'hFFFF_CF73_0000_C101, 64'hFFFF_FFFF_0000_0000, 64'hFFFF_FFFF_0000_0000, 64'hFFFF_C3FB_0000_03F1, 64'hFFFF_DFF7_0000_0001, 64'hDFFF_F3FF_00C0_0000, 64'hDFFF_0FFF_00C0_0000, 64'hDFF3_0FFF_00E0_0000},
        '{64'hFFFF_CF73_0000_C101, 64'hFFFF_FFFF_0000_0000, 64'hFFFF_FFFF_0000_0000, 64'hFFFF_C3FB_0000_03F1, 64'hFFFF_EFFF_0000_0001, 64'hFFBF_F3FF_0000_0000, 64'hFFBF_0FFF_0000_0000, 64'hFF93_0FFF_0000_0000},
        '{64'hFFFF_CF73_0000_C101, 64'hFFFF_FFFF_0000_0000, 64'hFFFF_FFFF_0000_0000, 64'hFFFF_C3FB_0000_03F1, 64'hFFFF_FFFF_0000_1001, 64'hDFFF_F3FF_00C0_0000, 64'hDFFF_0FFF_00C0_0000, 64'hDFF3_0FFF_00E0_0000},
        '{64'hFFFF_FF7F_0001_0109, 64'hFFFF_FFFF_0000_0000, 64'hFFFF_FFFF_0000_0000, 64'hFFFF_FCFB_0000_00F1, 64'hFFFF_CCF3_0000_0001, 64'hFFBF_F3FF_0000_0000, 64'hFFBF_0FFF_0000_0000, 64'hFF93_0FFF_0000_0000},
        '{64'hFFFF_FF7F_0001_0109, 64'hFFFF_FFFF_0000_0000, 64'hFFFF_FFFF_0000_0000, 64'hFFFF_FCFB_0000_00F1, 64'hFFFF_DFF7_0000_0001, 64'hDFFF_F3FF_00C0_0000, 64'hDFFF_0FFF_00C0_0000, 64'hDFF3_0FFF_00E0_0000},
        '{64'hFFFF_FF7F_0001_0109, 64'hFFFF_FFFF_0000_0000, 64'hFFFF_FFFF_0000_0000, 64'hFFFF_FCFB_0000_00F1, 64'hFFFF_EFFF_0000_0001, 64'hFFBF_F3FF_0000_0000, 64'hFFBF_0FFF_0000_0000, 64'hFF93_0FFF_0000_0000},
        '{64'hFFFF_FF7F_0001_0109, 64'hFFFF_FFFF_0000_0000, 64'hFFFF_FFFF_0000_0000, 64'hFFFF_FCFB_0000_00F1, 64'hFFFF_FFFF_0000_1001, 64'hDFFF_F3FF_00C0_0000, 64'hDFFF_0FFF_00C0_0000, 64'hDFF3_0FFF_00E0_0000}
    };
    return masks[set][item];
  endfunction

endpackage

// Types, constants and step functions of the self-test.
package lvt_bist_pkg;

  import lvt_pkg::*;

  // Constants serve both builds, so a build leaves some of them unused.
  /* verilator lint_off UNUSEDPARAM */

  // GENERATORS
  localparam int unsigned GenW = 32;
  localparam int unsigned NumGenerators = 10;
  localparam int unsigned GenLine0 = 0;
  localparam int unsigned GenField0 = 4;
  localparam int unsigned GenQual = 8;
  localparam int unsigned GenConfig = 9;
  localparam logic [GenW-1:0] GenTaps = 32'h8020_0003;
  localparam int unsigned GenJump = 32;  // steps per word served

  localparam logic [NumGenerators-1:0][GenW-1:0] GenOffset = {
    32'h2E2A_C13A,
    32'h8FF3_4781,
    32'hF1BB_CDC8,
    32'h5384_540F,
    32'hB54C_DA56,
    32'h1715_609D,
    32'h78DD_E6E4,
    32'hDAA6_6D2B,
    32'h3C6E_F372,
    32'h9E37_79B9
  };

  // COMPRESSORS AND SIGNATURES
  localparam logic [7:0] MisrTaps = 8'h1B;
  localparam int unsigned RecMisrW = 96;
  localparam int unsigned SigW = 32;
  localparam logic [SigW-1:0] SigTaps = 32'h04C1_1DB7;

  // Record vector fields
  localparam int unsigned RecFireLsb = 28;
  localparam int unsigned RecSourceLsb = 44;
  localparam int unsigned RecFieldLsb = 47;
  localparam int unsigned RecEventLsb = 53;
  localparam int unsigned RecLevelLsb = 69;

  // SESSION
  localparam int unsigned LengthW = 17;
  localparam int unsigned PeriodWords = 512;
  localparam int unsigned PeriodCountW = $clog2(PeriodWords + 1);

  typedef enum logic [0:0] {
    SESSION_SLOT = 1'b0,
    SESSION_TREE = 1'b1
  } session_e;

  typedef enum logic [2:0] {
    BIST_IDLE   = 3'd0,
    BIST_START  = 3'd1,
    BIST_LOAD   = 3'd2,
    BIST_COMMIT = 3'd3,
    BIST_RUN    = 3'd4,
    BIST_DRAIN  = 3'd5,
    BIST_SHIFT  = 3'd6,
    BIST_DONE   = 3'd7
  } bist_state_e;

  // Modes of the field-event register
  typedef enum logic [1:0] {
    FE_NORMAL = 2'd0,
    FE_GEN    = 2'd1,
    FE_MISR   = 2'd2,
    FE_SHIFT  = 2'd3
  } fe_mode_e;

  // FIELD GENERATOR
  localparam int unsigned ConfigIndexW = 4;  // field index X0[7:4] of a test comparator

  // Open field instance of one slot
  typedef struct packed {
    logic               open;
    logic [2:0]         entry;
    logic [1:0]         occurrence;
    logic               reference;   // bits follow a comparator value
    logic [1:0]         ref_cmp;
    logic               ref_b;       // B (1) or A (0) of that comparator
    logic [WeightW-1:0] weight;      // weight of the next bit
  } field_open_t;

  /* verilator lint_on UNUSEDPARAM */

  // STEP FUNCTIONS
  // A jump of many steps is a fixed linear map, so each bit is written as one
  // XOR over the state bits that reach it. Chaining single steps would leave
  // one XOR level per step on the path.
  function automatic logic [GenW-1:0][GenW-1:0] jump_rows(int unsigned steps);
    logic [GenW-1:0][GenW-1:0] rows;
    logic [GenW-1:0] column;
    rows = '0;
    for (int unsigned j = 0; j < GenW; j++) begin
      column = GenW'(1) << j;
      for (int unsigned step = 0; step < steps; step++) begin
        column = (column >> 1) ^ (column[0] ? GenTaps : '0);
      end
      for (int unsigned i = 0; i < GenW; i++) begin
        rows[i][j] = column[i];
      end
    end
    return rows;
  endfunction

  localparam logic [GenW-1:0][GenW-1:0] JumpRows = jump_rows(GenJump);
  localparam logic [GenW-1:0][GenW-1:0] DoubleJumpRows = jump_rows(2 * GenJump);

  function automatic logic [GenW-1:0] gen_map(logic [GenW-1:0][GenW-1:0] rows,
                                              logic [GenW-1:0] state);
    logic [GenW-1:0] next;
    for (int unsigned i = 0; i < GenW; i++) begin
      next[i] = ^(state & rows[i]);
    end
    return next;
  endfunction

  // one word served
  function automatic logic [GenW-1:0] gen_jump(logic [GenW-1:0] state);
    return gen_map(JumpRows, state);
  endfunction

  // two words served, R and Q of a field generator
  function automatic logic [GenW-1:0] gen_double_jump(logic [GenW-1:0] state);
    return gen_map(DoubleJumpRows, state);
  endfunction

  function automatic logic [GenW-1:0] gen_seed(logic [GenW-1:0] seed, int unsigned index);
    logic [GenW-1:0] start;
    start = seed ^ GenOffset[index];
    return (start == '0) ? GenOffset[index] : start;
  endfunction

  function automatic logic [SigW-1:0] sig_step(logic [SigW-1:0] sig, logic bit_in);
    return {sig[SigW-2:0], bit_in} ^ (sig[SigW-1] ? SigTaps : '0);
  endfunction

  // Field and width of an instance table entry
  function automatic field_id_e entry_field(logic [2:0] entry);
    unique case (entry)
      3'd0: return UART_DATA;
      3'd1: return SPI_WORD;
      3'd2: return I2C_DATA;
      3'd3: return LIN_PID;
      3'd4: return CAN_DLC;
      3'd5: return CAN_CRC;
      3'd6: return UART_PARITY;
      default: return SPI_WORD;
    endcase
  endfunction

  function automatic logic [WeightW-1:0] entry_width_m1(logic [2:0] entry);
    unique case (entry)
      3'd0: return 5'd7;
      3'd1: return 5'd31;
      3'd2: return 5'd7;
      3'd3: return 5'd7;
      3'd4: return 5'd3;
      3'd5: return 5'd14;
      3'd6: return 5'd0;
      default: return 5'd11;
    endcase
  endfunction

  function automatic logic entry_msb_first(logic [2:0] entry);
    return entry inside {3'd1, 3'd2, 3'd4, 3'd5};
  endfunction

  function automatic field_id_e error_field(logic [1:0] index);
    unique case (index)
      2'd0: return UART_FRAME_ERR;
      2'd1: return CAN_STUFF_ERR;
      2'd2: return LIN_CHECKSUM_ERR;
      default: return BITRATE_ERR;
    endcase
  endfunction

  // Comparator field of a test configuration
  function automatic field_id_e config_field(logic [3:0] index);
    unique case (index)
      4'd0: return UART_DATA;
      4'd1: return SPI_WORD;
      4'd2: return I2C_DATA;
      4'd3: return LIN_PID;
      4'd4: return CAN_DLC;
      4'd5: return CAN_CRC;
      4'd6: return UART_PARITY;
      4'd7: return SPI_WORD;
      4'd8: return I2C_START;
      4'd9: return SPI_CS_ABORT;
      4'd10: return UART_FRAME_ERR;
      4'd11: return CAN_STUFF_ERR;
      4'd12: return LIN_CHECKSUM_ERR;
      4'd13: return BITRATE_ERR;
      4'd14: return CAN_ID;
      default: return I2C_ADDR;
    endcase
  endfunction

endpackage

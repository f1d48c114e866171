// Shared types, enums and limits of the Luneville-TRIG trigger engine.
package lvt_pkg;

  // Limits serve every build, so a build leaves some of them unused.
  /* verilator lint_off UNUSEDPARAM */

  // LIMITS (sized for the large build)
  localparam int unsigned MaxChannels = 16;
  localparam int unsigned MaxSpc = 16;
  localparam int unsigned MaxSlots = 4;
  localparam int unsigned MaxStates = 8;
  localparam int unsigned MaxCounters = 4;
  localparam int unsigned MaxTimers = 2;
  localparam int unsigned MaxConditions = 8;
  localparam int unsigned NumComparators = 4;
  localparam int unsigned NumQualifiers = 2;
  localparam int unsigned NumBranches = 4;
  localparam int unsigned SeqSteps = 4;
  localparam int unsigned NumMarkers = 2;
  localparam int unsigned LineClock = 0;
  localparam int unsigned LineData = 1;
  localparam int unsigned LineSelect = 2;
  localparam int unsigned NumLines = 3;

  localparam int unsigned PosW = 4;
  localparam int unsigned ChanW = 4;
  localparam int unsigned SlotW = 2;
  localparam int unsigned StateW = 3;
  localparam int unsigned CondW = 3;
  localparam int unsigned SourceW = 3;
  localparam int unsigned FieldW = 6;
  localparam int unsigned OccW = 4;
  localparam int unsigned WeightW = 5;
  localparam int unsigned EpochW = 3;
  localparam int unsigned TsW = 48;
  localparam int unsigned FracW = 8;
  localparam int unsigned PeriodIntW = 25;
  localparam int unsigned PeriodW = PeriodIntW + FracW;
  localparam int unsigned SjwW = 24;
  localparam int unsigned LimitW = 25;
  localparam int unsigned TimeW = 40;
  localparam int unsigned PulseW = 32;
  localparam int unsigned MarginW = 8;
  localparam int unsigned GlitchW = 5;

  localparam logic [LimitW-1:0] LimitMax = LimitW'(1 << 24);
  localparam logic [PeriodIntW-1:0] PeriodIntMin = PeriodIntW'(8);
  localparam logic [PeriodIntW-1:0] PeriodIntMax = PeriodIntW'(1 << 24);
  localparam int unsigned DecisionFloor = 6;

  // FIELD IDS
  typedef enum logic [FieldW-1:0] {
    FIELD_NONE = 6'd0,
    UART_DATA = 6'd1,
    UART_PARITY = 6'd2,
    UART_PARITY_ERR = 6'd3,
    UART_FRAME_ERR = 6'd4,
    UART_BREAK = 6'd5,
    SPI_WORD = 6'd8,
    SPI_CS_ABORT = 6'd9,
    I2C_START = 6'd12,
    I2C_RESTART = 6'd13,
    I2C_STOP = 6'd14,
    I2C_ADDR = 6'd15,
    I2C_RW = 6'd16,
    I2C_ACK = 6'd17,
    I2C_DATA = 6'd18,
    LIN_BREAK = 6'd20,
    LIN_SYNC = 6'd21,
    LIN_PID = 6'd22,
    LIN_DATA = 6'd23,
    LIN_CHECKSUM = 6'd24,
    LIN_SYNC_ERR = 6'd25,
    LIN_PARITY_ERR = 6'd26,
    LIN_CHECKSUM_ERR = 6'd27,
    LIN_FRAME_ERR = 6'd28,
    CAN_SOF = 6'd32,
    CAN_ID = 6'd33,
    CAN_RTR = 6'd34,
    CAN_IDE = 6'd35,
    CAN_DLC = 6'd36,
    CAN_DATA = 6'd37,
    CAN_CRC = 6'd38,
    CAN_ACK = 6'd39,
    CAN_EOF = 6'd40,
    CAN_STUFF_ERR = 6'd41,
    CAN_CRC_ERR = 6'd42,
    CAN_FORM_ERR = 6'd43,
    CAN_ACK_ERR = 6'd44,
    CAN_SRR = 6'd45,
    BITRATE_ERR = 6'd56,
    QUAL0 = 6'd60,
    QUAL1 = 6'd61,
    TIMER0 = 6'd62,
    TIMER1 = 6'd63
  } field_id_e;

  // PROTOCOLS AND MODES
  typedef enum logic [2:0] {
    PROTO_OFF = 3'd0,
    PROTO_UART = 3'd1,
    PROTO_LIN = 3'd2,
    PROTO_CAN = 3'd3,
    PROTO_SPI = 3'd4,
    PROTO_I2C = 3'd5
  } proto_e;

  typedef enum logic [2:0] {
    PARITY_NONE = 3'd0,
    PARITY_EVEN = 3'd1,
    PARITY_ODD = 3'd2,
    PARITY_MARK = 3'd3,
    PARITY_SPACE = 3'd4
  } parity_e;

  typedef enum logic [3:0] {
    MARK_NONE = 4'd0,
    MARK_CS_ASSERT = 4'd1,
    MARK_CS_RELEASE = 4'd2,
    MARK_START = 4'd3,
    MARK_RESTART = 4'd4,
    MARK_STOP = 4'd5,
    MARK_BREAK_END = 4'd6,
    MARK_IDLE = 4'd7,
    MARK_RATE_ERR = 4'd8
  } marker_kind_e;

  typedef enum logic [1:0] {
    CMP_MASK_EQ = 2'd0,
    CMP_MASK_NE = 2'd1,
    CMP_IN_RANGE = 2'd2,
    CMP_OUT_RANGE = 2'd3
  } cmp_kind_e;

  typedef enum logic [1:0] {
    BR_COND = 2'd0,
    BR_COUNTER = 2'd1,
    BR_TIMEOUT = 2'd2
  } branch_kind_e;

  typedef enum logic [1:0] {
    WIN_NONE = 2'd0,
    WIN_WITHIN = 2'd1,
    WIN_AFTER = 2'd2
  } window_e;

  typedef enum logic [1:0] {
    ACT_ADVANCE = 2'd0,
    ACT_TRIGGER = 2'd1,
    ACT_RESTART = 2'd2
  } action_e;

  typedef enum logic [1:0] {
    ARM_DISARMED = 2'd0,
    ARM_ARMED = 2'd1,
    ARM_HOLDOFF = 2'd2,
    ARM_DONE = 2'd3
  } arm_state_e;

  typedef enum logic [1:0] {
    QUAL_OFF = 2'd0,
    QUAL_SETUP_HOLD = 2'd1,
    QUAL_PULSE = 2'd2
  } qual_kind_e;

  typedef enum logic [1:0] {
    PULSE_LESS = 2'd0,
    PULSE_GREATER = 2'd1,
    PULSE_INSIDE = 2'd2,
    PULSE_OUTSIDE = 2'd3
  } pulse_mode_e;

  // SOURCE CODES OF A TRIGGER RECORD
  localparam logic [SourceW-1:0] SrcQual0 = 3'd4;
  localparam logic [SourceW-1:0] SrcTimer0 = 3'd6;

  // PIPELINE WORD TAG
  typedef struct packed {
    logic              valid;
    logic [EpochW-1:0] epoch;
  } word_tag_t;

  // BITREC OUTPUT
  typedef struct packed {
    logic            valid;
    logic            value;
    logic            sof;
    logic [PosW-1:0] pos;
  } decision_t;

  typedef struct packed {
    logic            valid;
    marker_kind_e    kind;
    logic [PosW-1:0] pos;
  } marker_t;

  // FIELD-EVENT REGISTER
  typedef struct packed {
    logic               valid;      // field bit present
    field_id_e          field;
    logic [OccW-1:0]    occurrence;
    logic               value;
    logic [WeightW-1:0] weight;
    logic [WeightW-1:0] width_m1;
    logic               first;
    logic               last;
    logic               msb_first;
    logic               err_valid;
    field_id_e          err_field;
    logic [PosW-1:0]    pos;
  } fe_lane_t;

  typedef struct packed {
    logic            valid;
    logic            frame_start;
    logic            abort;
    field_id_e       field;       // event id or FIELD_NONE
    logic [PosW-1:0] pos;
  } fe_marker_t;

  // TRIGGER RECORD
  typedef struct packed {
    logic [TsW-1:0]     timestamp;
    logic [StateW-1:0]  state;
    logic [SourceW-1:0] source;
    field_id_e          field;
  } record_t;

  // CONFIGURATION: FRONT
  typedef struct packed {
    qual_kind_e          kind;
    logic [ChanW-1:0]    clock_channel;
    logic                clock_falling;
    logic [MaxChannels-1:0] data_mask;
    logic [MarginW-1:0]  setup;
    logic [MarginW-1:0]  hold;
    logic [ChanW-1:0]    pulse_channel;
    logic                pulse_low;
    pulse_mode_e         pulse_mode;
    logic [PulseW-1:0]   pulse_min;
    logic [PulseW-1:0]   pulse_max;
  } qual_cfg_t;

  // CONFIGURATION: SLOT
  typedef struct packed {
    proto_e                         proto;
    logic [NumLines-1:0][ChanW-1:0] line_channel;
    logic [NumLines-1:0]            line_invert;
    logic [PeriodW-1:0]             period;        // samples, FracW fraction bits
    logic [PeriodW-1:0]             sample_point;  // samples from bit start
    logic [SjwW-1:0]                sjw;
    logic [3:0]                     uart_data_bits;
    parity_e                        uart_parity;
    logic                           uart_stop2;
    logic [5:0]                     spi_word_bits;
    logic                           spi_msb_first;
    logic                           spi_cpol;
    logic                           spi_cpha;
    logic                           spi_cs_high;
    logic                           lin_enhanced;
    logic                           can_reserved;
  } slot_cfg_t;

  // CONFIGURATION: TREE
  typedef struct packed {
    logic            enable;
    cmp_kind_e       kind;
    field_id_e       field;
    logic            occ_any;
    logic [OccW-1:0] occurrence;
    logic            format;      // CAN_ID extended, I2C_ADDR 10-bit
    logic [31:0]     a;           // value or low bound
    logic [31:0]     b;           // mask or high bound
  } cmp_cfg_t;

  // Comparator instance state as the self-test observes it
  typedef struct packed {
    logic [1:0] ord_high;  // EQ 0, LT 1, GT 2
    logic [1:0] ord_low;
    logic       mismatch;
    logic       result;
    logic       decided;
    logic       live;
  } cmp_obs_t;

  typedef struct packed {
    logic                                     enable;
    logic [MaxSlots-1:0][NumComparators-1:0]  cmp_mask;
    logic [MaxSlots-1:0]                      slot_and;
    logic [MaxSlots-1:0]                      slot_mask;
    logic [NumQualifiers-1:0]                 qual_mask;
    logic                                     top_and;
  } cond_cfg_t;

  // CONFIGURATION: SEQUENCER
  typedef struct packed {
    logic              enable;
    branch_kind_e      kind;
    logic [CondW-1:0]  index;
    window_e           window;
    logic              window_timer;
    action_e           action;
    logic [StateW-1:0] target;
  } branch_cfg_t;

  typedef struct packed {
    logic [StateW-1:0] state;
    logic [CondW-1:0]  cond;
    logic [LimitW-1:0] limit;
  } counter_cfg_t;

  typedef struct packed {
    logic [StateW-1:0] state;
    logic [TimeW-1:0]  length;
  } timer_cfg_t;

  typedef struct packed {
    logic              by_events;
    logic [CondW-1:0]  cond;
    logic [TimeW-1:0]  length;
    logic [LimitW-1:0] events;
  } holdoff_cfg_t;

  /* verilator lint_on UNUSEDPARAM */

endpackage

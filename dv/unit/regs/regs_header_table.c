#include <stdio.h>
#include <stdlib.h>

#include "lvt_regs.h"

struct build {
  unsigned channels, spc, slots, states, counters, timers, conditions, lanes;
};

static const char *const access_names[] = {"RO", "RW", "SH", "W1", "W1C"};

/* REG offset access defined-bits writable-bits reset name, in hexadecimal */
static void reg(unsigned offset, unsigned access, uint32_t fields, uint32_t writable,
                uint32_t reset, const char *name, int instance, int sub) {
  char label[64];
  if (instance < 0) {
    snprintf(label, sizeof label, "%s", name);
  } else if (sub < 0) {
    snprintf(label, sizeof label, "%s(%d)", name, instance);
  } else {
    snprintf(label, sizeof label, "%s(%d,%d)", name, instance, sub);
  }
  printf("REG %03x %s %08x %08x %08x %s\n", offset, access_names[access], (unsigned)fields,
         (unsigned)writable, (unsigned)reset, label);
}

/* GAP offset name, for an instance that the build lacks */
static void gap(unsigned offset, const char *name, int instance, int sub) {
  if (sub < 0) {
    printf("GAP %03x %s(%d)\n", offset, name, instance);
  } else {
    printf("GAP %03x %s(%d,%d)\n", offset, name, instance, sub);
  }
}

/* Instance registers: the writable bits of an SH register are its defined bits. */
static void config(int present, unsigned offset, uint32_t fields, uint32_t reset,
                   const char *name, int instance, int sub) {
  if (present) {
    reg(offset, LVT_ACCESS_SH, fields, fields, reset, name, instance, sub);
  } else {
    gap(offset, name, instance, sub);
  }
}

static uint32_t low_bits(unsigned count) {
  return count >= 32u ? 0xFFFFFFFFu : ((1u << count) - 1u);
}

static void global_registers(const struct build *b) {
  uint32_t build0 = LVT_FIELD(b->channels, LVT_BUILD0_NUM_CHANNELS_SHIFT, LVT_BUILD0_NUM_CHANNELS_MASK) |
                    LVT_FIELD(b->spc, LVT_BUILD0_SPC_SHIFT, LVT_BUILD0_SPC_MASK) |
                    LVT_FIELD(b->slots, LVT_BUILD0_NUM_SLOTS_SHIFT, LVT_BUILD0_NUM_SLOTS_MASK) |
                    LVT_FIELD(b->states, LVT_BUILD0_NUM_STATES_SHIFT, LVT_BUILD0_NUM_STATES_MASK);
  uint32_t build1 =
      LVT_FIELD(b->counters, LVT_BUILD1_NUM_COUNTERS_SHIFT, LVT_BUILD1_NUM_COUNTERS_MASK) |
      LVT_FIELD(b->timers, LVT_BUILD1_NUM_TIMERS_SHIFT, LVT_BUILD1_NUM_TIMERS_MASK) |
      LVT_FIELD(b->conditions, LVT_BUILD1_NUM_CONDITIONS_SHIFT, LVT_BUILD1_NUM_CONDITIONS_MASK) |
      LVT_FIELD(b->lanes, LVT_BUILD1_DECISION_LANES_SHIFT, LVT_BUILD1_DECISION_LANES_MASK);
  uint32_t run = LVT_STATUS_RUN_MASK & (low_bits(b->slots) << LVT_STATUS_RUN_SHIFT);
  uint32_t irq = LVT_IRQ_SINGLE_TRIGGER_MASK | LVT_IRQ_SELF_TEST_MASK | LVT_IRQ_COMMIT_REFUSED_MASK;

  reg(LVT_ID, LVT_ID_ACCESS, 0xFFFFFFFFu, 0, LVT_ID_RESET, "ID", -1, -1);
  reg(LVT_BUILD0, LVT_BUILD0_ACCESS, 0xFFFFFFFFu, 0, build0, "BUILD0", -1, -1);
  reg(LVT_BUILD1, LVT_BUILD1_ACCESS, 0xFFFFFFFFu, 0, build1, "BUILD1", -1, -1);
  reg(LVT_CTRL, LVT_CTRL_ACCESS, 0, LVT_CTRL_ARM_MASK | LVT_CTRL_DISARM_MASK, 0, "CTRL", -1, -1);
  reg(LVT_MODE, LVT_MODE_ACCESS, LVT_MODE_SINGLE_SHOT_MASK, LVT_MODE_SINGLE_SHOT_MASK, 0, "MODE",
      -1, -1);
  reg(LVT_STATUS, LVT_STATUS_ACCESS,
      LVT_STATUS_ARM_STATE_MASK | LVT_STATUS_STATE_MASK | run | LVT_STATUS_SELF_TEST_MASK, 0, 0,
      "STATUS", -1, -1);
  reg(LVT_ERROR, LVT_ERROR_ACCESS, LVT_ERROR_COMMIT_REFUSED_MASK | LVT_ERROR_OVERRUN_MASK,
      LVT_ERROR_COMMIT_REFUSED_MASK | LVT_ERROR_OVERRUN_MASK, 0, "ERROR", -1, -1);
  reg(LVT_ERROR_ADDR, LVT_ERROR_ADDR_ACCESS, LVT_ERROR_ADDR_MASK, 0, 0, "ERROR_ADDR", -1, -1);
  reg(LVT_IRQ_STATUS, LVT_IRQ_STATUS_ACCESS, irq, irq, 0, "IRQ_STATUS", -1, -1);
  reg(LVT_IRQ_ENABLE, LVT_IRQ_ENABLE_ACCESS, irq, irq, 0, "IRQ_ENABLE", -1, -1);
  reg(LVT_TRIG_COUNT, LVT_TRIG_COUNT_ACCESS, LVT_TRIG_COUNT_MASK, 0, 0, "TRIG_COUNT", -1, -1);
  reg(LVT_LAST_TS_LO, LVT_LAST_TS_LO_ACCESS, LVT_LAST_TS_LO_MASK, 0, 0, "LAST_TS_LO", -1, -1);
  reg(LVT_LAST_TS_HI, LVT_LAST_TS_HI_ACCESS, LVT_LAST_TS_HI_MASK, 0, 0, "LAST_TS_HI", -1, -1);
  reg(LVT_LAST_INFO, LVT_LAST_INFO_ACCESS,
      LVT_LAST_INFO_STATE_MASK | LVT_LAST_INFO_SOURCE_MASK | LVT_LAST_INFO_FIELD_MASK |
          LVT_LAST_INFO_VALID_MASK,
      0, 0, "LAST_INFO", -1, -1);
  reg(LVT_REARM_TS_LO, LVT_REARM_TS_LO_ACCESS, LVT_REARM_TS_LO_MASK, 0, 0, "REARM_TS_LO", -1, -1);
  reg(LVT_REARM_TS_HI, LVT_REARM_TS_HI_ACCESS, LVT_REARM_TS_HI_MASK | LVT_REARM_TS_HI_VALID_MASK, 0,
      0, "REARM_TS_HI", -1, -1);
}

static void self_test_registers(const struct build *b) {
  unsigned s;

  reg(LVT_BIST_CTRL, LVT_BIST_CTRL_ACCESS, 0, LVT_BIST_CTRL_START_MASK, 0, "BIST_CTRL", -1, -1);
  reg(LVT_BIST_CFG, LVT_BIST_CFG_ACCESS, LVT_BIST_CFG_SESSION_MASK, LVT_BIST_CFG_SESSION_MASK, 0,
      "BIST_CFG", -1, -1);
  reg(LVT_BIST_LEN, LVT_BIST_LEN_ACCESS, LVT_BIST_LEN_MASK, LVT_BIST_LEN_MASK, LVT_BIST_LEN_RESET,
      "BIST_LEN", -1, -1);
  reg(LVT_BIST_SEED, LVT_BIST_SEED_ACCESS, LVT_BIST_SEED_MASK, LVT_BIST_SEED_MASK,
      LVT_BIST_SEED_RESET, "BIST_SEED", -1, -1);
  reg(LVT_BIST_STATUS, LVT_BIST_STATUS_ACCESS,
      LVT_BIST_STATUS_BUSY_MASK | LVT_BIST_STATUS_DONE_MASK | LVT_BIST_STATUS_SESSION_MASK, 0, 0,
      "BIST_STATUS", -1, -1);
  for (s = 0; s < LVT_MAX_SLOTS; s++) {
    if (s < b->slots) {
      reg(LVT_BIST_SIG_FE(s), LVT_BIST_SIG_FE_ACCESS, LVT_BIST_SIG_FE_MASK, 0, 0, "BIST_SIG_FE",
          (int)s, -1);
    } else {
      gap(LVT_BIST_SIG_FE(s), "BIST_SIG_FE", (int)s, -1);
    }
  }
  reg(LVT_BIST_SIG_REC, LVT_BIST_SIG_REC_ACCESS, LVT_BIST_SIG_REC_MASK, 0, 0, "BIST_SIG_REC", -1,
      -1);
}

static void front_registers(const struct build *b) {
  unsigned ch;
  unsigned q;
  uint32_t qual_ctrl = LVT_QUAL_CTRL_KIND_MASK | LVT_QUAL_CTRL_CLOCK_CHANNEL_MASK |
                       LVT_QUAL_CTRL_CLOCK_FALLING_MASK | LVT_QUAL_CTRL_PULSE_CHANNEL_MASK |
                       LVT_QUAL_CTRL_PULSE_LOW_MASK | LVT_QUAL_CTRL_PULSE_MODE_MASK;
  uint32_t data_mask = LVT_QUAL_MASK_DATA_MASK & (low_bits(b->channels) << LVT_QUAL_MASK_DATA_SHIFT);

  for (ch = 0; ch < LVT_MAX_CHANNELS; ch++) {
    config(ch < b->channels, LVT_GLITCH(ch), LVT_GLITCH_N_MASK, 0, "GLITCH", (int)ch, -1);
  }
  for (q = 0; q < LVT_NUM_QUALIFIERS; q++) {
    config(1, LVT_QUAL_CTRL(q), qual_ctrl, 0, "QUAL_CTRL", (int)q, -1);
    config(1, LVT_QUAL_MASK(q), data_mask, 0, "QUAL_MASK", (int)q, -1);
    config(1, LVT_QUAL_MARGIN(q), LVT_QUAL_MARGIN_SETUP_MASK | LVT_QUAL_MARGIN_HOLD_MASK, 0,
           "QUAL_MARGIN", (int)q, -1);
    config(1, LVT_QUAL_MIN(q), LVT_QUAL_MIN_MASK, 0, "QUAL_MIN", (int)q, -1);
    config(1, LVT_QUAL_MAX(q), LVT_QUAL_MAX_MASK, 0, "QUAL_MAX", (int)q, -1);
  }
}

static void slot_registers(const struct build *b) {
  unsigned s;
  unsigned c;
  uint32_t lines = LVT_SLOT_LINES_CLOCK_CHANNEL_MASK | LVT_SLOT_LINES_CLOCK_INVERT_MASK |
                   LVT_SLOT_LINES_DATA_CHANNEL_MASK | LVT_SLOT_LINES_DATA_INVERT_MASK |
                   LVT_SLOT_LINES_SELECT_CHANNEL_MASK | LVT_SLOT_LINES_SELECT_INVERT_MASK;
  uint32_t uart = LVT_SLOT_UART_DATA_BITS_MASK | LVT_SLOT_UART_PARITY_MASK |
                  LVT_SLOT_UART_STOP2_MASK;
  uint32_t spi = LVT_SLOT_SPI_WORD_BITS_MASK | LVT_SLOT_SPI_MSB_FIRST_MASK | LVT_SLOT_SPI_CPOL_MASK |
                 LVT_SLOT_SPI_CPHA_MASK | LVT_SLOT_SPI_CS_HIGH_MASK;
  uint32_t cmp_ctrl = LVT_CMP_CTRL_ENABLE_MASK | LVT_CMP_CTRL_KIND_MASK | LVT_CMP_CTRL_FIELD_MASK |
                      LVT_CMP_CTRL_ANY_OCCURRENCE_MASK | LVT_CMP_CTRL_OCCURRENCE_MASK |
                      LVT_CMP_CTRL_FORMAT_MASK;

  for (s = 0; s < LVT_MAX_SLOTS; s++) {
    int present = s < b->slots;
    int i = (int)s;
    config(present, LVT_SLOT_PROTO(s), LVT_SLOT_PROTO_MASK, 0, "SLOT_PROTO", i, -1);
    config(present, LVT_SLOT_LINES(s), lines, 0, "SLOT_LINES", i, -1);
    config(present, LVT_SLOT_PERIOD(s), LVT_SLOT_PERIOD_MASK, LVT_SLOT_PERIOD_RESET, "SLOT_PERIOD",
           i, -1);
    config(present, LVT_SLOT_SAMPLE(s), LVT_SLOT_SAMPLE_MASK, LVT_SLOT_SAMPLE_RESET, "SLOT_SAMPLE",
           i, -1);
    config(present, LVT_SLOT_FRAC(s), LVT_SLOT_FRAC_PERIOD_MASK | LVT_SLOT_FRAC_SAMPLE_MASK, 0,
           "SLOT_FRAC", i, -1);
    config(present, LVT_SLOT_SJW(s), LVT_SLOT_SJW_MASK, LVT_SLOT_SJW_RESET, "SLOT_SJW", i, -1);
    config(present, LVT_SLOT_UART(s), uart, LVT_SLOT_UART_RESET, "SLOT_UART", i, -1);
    config(present, LVT_SLOT_SPI(s), spi, LVT_SLOT_SPI_RESET, "SLOT_SPI", i, -1);
    config(present, LVT_SLOT_EXT(s), LVT_SLOT_EXT_LIN_ENHANCED_MASK, 0, "SLOT_EXT", i, -1);
    for (c = 0; c < LVT_NUM_COMPARATORS; c++) {
      config(present, LVT_CMP_CTRL(s, c), cmp_ctrl, 0, "CMP_CTRL", i, (int)c);
      config(present, LVT_CMP_A(s, c), LVT_CMP_A_MASK, 0, "CMP_A", i, (int)c);
      config(present, LVT_CMP_B(s, c), LVT_CMP_B_MASK, 0, "CMP_B", i, (int)c);
    }
  }
}

static void sequencer_registers(const struct build *b) {
  unsigned k;
  unsigned s;
  unsigned st;
  uint32_t cond_ctrl = LVT_COND_CTRL_ENABLE_MASK | LVT_COND_CTRL_TOP_AND_MASK |
                       (LVT_COND_CTRL_SLOT_MASK_MASK & (low_bits(b->slots) << LVT_COND_CTRL_SLOT_MASK_SHIFT)) |
                       LVT_COND_CTRL_QUAL_MASK_MASK;
  uint32_t cond_slots = 0;
  uint32_t branch = LVT_BRANCH_ENABLE_MASK | LVT_BRANCH_KIND_MASK | LVT_BRANCH_INDEX_MASK |
                    LVT_BRANCH_WINDOW_MASK | LVT_BRANCH_WINDOW_TIMER_MASK | LVT_BRANCH_ACTION_MASK |
                    LVT_BRANCH_TARGET_MASK;

  for (s = 0; s < b->slots; s++) {
    cond_slots |= LVT_COND_SLOTS_CMP_MASK_MASK(s) | LVT_COND_SLOTS_AND_MASK(s);
  }
  for (k = 0; k < LVT_MAX_CONDITIONS; k++) {
    config(k < b->conditions, LVT_COND_CTRL(k), cond_ctrl, 0, "COND_CTRL", (int)k, -1);
    config(k < b->conditions, LVT_COND_SLOTS(k), cond_slots, 0, "COND_SLOTS", (int)k, -1);
  }
  for (st = 0; st < LVT_MAX_STATES; st++) {
    for (k = 0; k < LVT_NUM_BRANCHES; k++) {
      config(st < b->states, LVT_BRANCH(st, k), branch, 0, "BRANCH", (int)st, (int)k);
    }
  }
  for (k = 0; k < LVT_MAX_COUNTERS; k++) {
    config(k < b->counters, LVT_COUNTER_CTRL(k),
           LVT_COUNTER_CTRL_STATE_MASK | LVT_COUNTER_CTRL_CONDITION_MASK, 0, "COUNTER_CTRL", (int)k,
           -1);
    config(k < b->counters, LVT_COUNTER_LIMIT(k), LVT_COUNTER_LIMIT_MASK, LVT_COUNTER_LIMIT_RESET,
           "COUNTER_LIMIT", (int)k, -1);
  }
  for (k = 0; k < LVT_MAX_TIMERS; k++) {
    config(k < b->timers, LVT_TIMER_STATE(k), LVT_TIMER_STATE_MASK, 0, "TIMER_STATE", (int)k, -1);
    config(k < b->timers, LVT_TIMER_LEN_LO(k), LVT_TIMER_LEN_LO_MASK, LVT_TIMER_LEN_LO_RESET,
           "TIMER_LEN_LO", (int)k, -1);
    config(k < b->timers, LVT_TIMER_LEN_HI(k), LVT_TIMER_LEN_HI_MASK, 0, "TIMER_LEN_HI", (int)k, -1);
  }
  reg(LVT_HOLDOFF_CTRL, LVT_HOLDOFF_CTRL_ACCESS,
      LVT_HOLDOFF_CTRL_BY_EVENTS_MASK | LVT_HOLDOFF_CTRL_CONDITION_MASK,
      LVT_HOLDOFF_CTRL_BY_EVENTS_MASK | LVT_HOLDOFF_CTRL_CONDITION_MASK, 0, "HOLDOFF_CTRL", -1, -1);
  reg(LVT_HOLDOFF_LEN_LO, LVT_HOLDOFF_LEN_LO_ACCESS, LVT_HOLDOFF_LEN_LO_MASK,
      LVT_HOLDOFF_LEN_LO_MASK, LVT_HOLDOFF_LEN_LO_RESET, "HOLDOFF_LEN_LO", -1, -1);
  reg(LVT_HOLDOFF_LEN_HI, LVT_HOLDOFF_LEN_HI_ACCESS, LVT_HOLDOFF_LEN_HI_MASK,
      LVT_HOLDOFF_LEN_HI_MASK, 0, "HOLDOFF_LEN_HI", -1, -1);
  reg(LVT_HOLDOFF_EVENTS, LVT_HOLDOFF_EVENTS_ACCESS, LVT_HOLDOFF_EVENTS_MASK,
      LVT_HOLDOFF_EVENTS_MASK, LVT_HOLDOFF_EVENTS_RESET, "HOLDOFF_EVENTS", -1, -1);
}

#define FIELD_ID(name) printf("FIELD %u %s\n", LVT_FIELD_##name, #name)

static void field_ids(void) {
  printf("FIELDREG %03x %x %08x\n", LVT_CMP_CTRL(0, 0), LVT_CMP_CTRL_FIELD_SHIFT,
         (unsigned)LVT_CMP_CTRL_FIELD_MASK);
  FIELD_ID(NONE);
  FIELD_ID(UART_DATA);
  FIELD_ID(UART_PARITY);
  FIELD_ID(UART_PARITY_ERR);
  FIELD_ID(UART_FRAME_ERR);
  FIELD_ID(UART_BREAK);
  FIELD_ID(SPI_WORD);
  FIELD_ID(SPI_CS_ABORT);
  FIELD_ID(I2C_START);
  FIELD_ID(I2C_RESTART);
  FIELD_ID(I2C_STOP);
  FIELD_ID(I2C_ADDR);
  FIELD_ID(I2C_RW);
  FIELD_ID(I2C_ACK);
  FIELD_ID(I2C_DATA);
  FIELD_ID(LIN_BREAK);
  FIELD_ID(LIN_SYNC);
  FIELD_ID(LIN_PID);
  FIELD_ID(LIN_DATA);
  FIELD_ID(LIN_CHECKSUM);
  FIELD_ID(LIN_SYNC_ERR);
  FIELD_ID(LIN_PARITY_ERR);
  FIELD_ID(LIN_CHECKSUM_ERR);
  FIELD_ID(LIN_FRAME_ERR);
  FIELD_ID(CAN_SOF);
  FIELD_ID(CAN_ID);
  FIELD_ID(CAN_RTR);
  FIELD_ID(CAN_IDE);
  FIELD_ID(CAN_DLC);
  FIELD_ID(CAN_DATA);
  FIELD_ID(CAN_CRC);
  FIELD_ID(CAN_ACK);
  FIELD_ID(CAN_EOF);
  FIELD_ID(CAN_STUFF_ERR);
  FIELD_ID(CAN_CRC_ERR);
  FIELD_ID(CAN_FORM_ERR);
  FIELD_ID(CAN_ACK_ERR);
  FIELD_ID(CAN_SRR);
  FIELD_ID(BITRATE_ERR);
  FIELD_ID(QUAL0);
  FIELD_ID(QUAL1);
  FIELD_ID(TIMER0);
  FIELD_ID(TIMER1);
}

int main(int argc, char **argv) {
  struct build b;
  unsigned *counts[] = {&b.channels, &b.spc,    &b.slots,      &b.states,
                        &b.counters, &b.timers, &b.conditions, &b.lanes};
  int i;

  if (argc != 9) {
    fprintf(stderr,
            "usage: %s channels spc slots states counters timers conditions lanes\n", argv[0]);
    return 2;
  }
  for (i = 0; i < 8; i++) {
    *counts[i] = (unsigned)strtoul(argv[i + 1], NULL, 0);
  }

  global_registers(&b);
  self_test_registers(&b);
  front_registers(&b);
  slot_registers(&b);
  sequencer_registers(&b);
  field_ids();

  /* CTRL offset arm-bit disarm-bit */
  printf("CTRL %03x %08x %08x\n", LVT_CTRL, (unsigned)LVT_CTRL_ARM_MASK,
         (unsigned)LVT_CTRL_DISARM_MASK);

  /* ILLEGAL offset value, which makes the next commit fail at offset (protocol 7 is above 5) */
  printf("ILLEGAL %03x %08x\n", LVT_SLOT_PROTO(0),
         (unsigned)LVT_FIELD(7u, LVT_SLOT_PROTO_SHIFT, LVT_SLOT_PROTO_MASK));
  return 0;
}

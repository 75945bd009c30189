/* =============================================================================
 * pyl_regs_check.c : Register header against the specification's map
 * ============================================================================= */

#include <stdio.h>
#include <string.h>

#include "pyl_regs.h"

/* Mask of the field [high:low] */
#define FIELD(high, low) (((1ul << ((high) - (low) + 1)) - 1ul) << (low))
#define BIT(n)           (1ul << (n))
#define ROW(macro, spec) {#macro, (unsigned long)(macro), (spec)}

struct row {
  const char   *name;
  unsigned long header;
  unsigned long spec;
};

/* =============================================================================
 * Values transcribed from the Poissy-LL Interface Specification, section 11
 * ============================================================================= */
static const struct row rows[] = {
  /* Offsets */
  ROW(PYL_ID,                        0x000ul),
  ROW(PYL_CTRL,                      0x004ul),
  ROW(PYL_STATUS,                    0x008ul),
  ROW(PYL_IRQ_STATUS,                0x00Cul),
  ROW(PYL_IRQ_ENABLE,                0x010ul),
  ROW(PYL_HOLD,                      0x014ul),
  ROW(PYL_ACK_BOUND,                 0x018ul),
  ROW(PYL_REPLAY_TIMEOUT,            0x01Cul),
  ROW(PYL_NAK_TIMEOUT,               0x020ul),
  ROW(PYL_IDLE_COUNT,                0x024ul),
  ROW(PYL_INIT_PERIOD,               0x028ul),
  ROW(PYL_WIDTH_TIMEOUT,             0x02Cul),
  ROW(PYL_CREDIT_TIMEOUT,            0x030ul),
  ROW(PYL_QUIET,                     0x034ul),
  ROW(PYL_COUNTER_BASE,              0x100ul),

  /* Reset values */
  ROW(PYL_ID_VALUE,                  0x504C4C01ul),
  ROW(PYL_CTRL_RESET,                0x00000102ul),
  ROW(PYL_IRQ_STATUS_RESET,          0x00000000ul),
  ROW(PYL_IRQ_ENABLE_RESET,          0x00000000ul),
  ROW(PYL_HOLD_RESET,                0x00000028ul),
  ROW(PYL_ACK_BOUND_RESET,           0x00100040ul),
  ROW(PYL_REPLAY_TIMEOUT_RESET,      0x00000200ul),
  ROW(PYL_NAK_TIMEOUT_RESET,         0x00000100ul),
  ROW(PYL_IDLE_COUNT_RESET,          0x00000100ul),
  ROW(PYL_INIT_PERIOD_RESET,         0x00000080ul),
  ROW(PYL_WIDTH_TIMEOUT_RESET,       0x00000200ul),
  ROW(PYL_CREDIT_TIMEOUT_RESET,      0x00000200ul),
  ROW(PYL_QUIET_RESET,               0x00000200ul),
  ROW(PYL_COUNTER_RESET,             0x00000000ul),

  /* CTRL */
  ROW(PYL_CTRL_TARGET_WIDTH_SHIFT,   0ul),
  ROW(PYL_CTRL_TARGET_WIDTH_MASK,    FIELD(1, 0)),
  ROW(PYL_CTRL_STANDBY_EN_SHIFT,     8ul),
  ROW(PYL_CTRL_STANDBY_EN_MASK,      FIELD(8, 8)),
  ROW(PYL_CTRL_WAKE_SHIFT,           9ul),
  ROW(PYL_CTRL_WAKE_MASK,            FIELD(9, 9)),

  /* Width codes */
  ROW(PYL_WIDTH_X2,                  0ul),
  ROW(PYL_WIDTH_X4,                  1ul),
  ROW(PYL_WIDTH_X8,                  2ul),

  /* STATUS */
  ROW(PYL_STATUS_LINK_STATE_SHIFT,   0ul),
  ROW(PYL_STATUS_LINK_STATE_MASK,    FIELD(2, 0)),
  ROW(PYL_STATUS_TX_WIDTH_SHIFT,     4ul),
  ROW(PYL_STATUS_TX_WIDTH_MASK,      FIELD(5, 4)),
  ROW(PYL_STATUS_RX_WIDTH_SHIFT,     6ul),
  ROW(PYL_STATUS_RX_WIDTH_MASK,      FIELD(7, 6)),
  ROW(PYL_STATUS_LANE_EN_SHIFT,      8ul),
  ROW(PYL_STATUS_LANE_EN_MASK,       FIELD(15, 8)),
  ROW(PYL_STATUS_LANE_READY_SHIFT,   16ul),
  ROW(PYL_STATUS_LANE_READY_MASK,    FIELD(23, 16)),
  ROW(PYL_STATUS_EIDLE_REQ_SHIFT,    24ul),
  ROW(PYL_STATUS_EIDLE_REQ_MASK,     FIELD(24, 24)),
  ROW(PYL_STATUS_EIDLE_ACK_SHIFT,    25ul),
  ROW(PYL_STATUS_EIDLE_ACK_MASK,     FIELD(25, 25)),
  ROW(PYL_STATUS_WIDTH_BUSY_SHIFT,   26ul),
  ROW(PYL_STATUS_WIDTH_BUSY_MASK,    FIELD(26, 26)),
  ROW(PYL_STATUS_REPLAY_EMPTY_SHIFT, 27ul),
  ROW(PYL_STATUS_REPLAY_EMPTY_MASK,  FIELD(27, 27)),
  ROW(PYL_STATUS_RXBUF_EMPTY_SHIFT,  28ul),
  ROW(PYL_STATUS_RXBUF_EMPTY_MASK,   FIELD(28, 28)),

  /* Link states */
  ROW(PYL_LINK_QUIET,                0ul),
  ROW(PYL_LINK_INIT,                 1ul),
  ROW(PYL_LINK_UP,                   2ul),
  ROW(PYL_LINK_RETRAIN,              3ul),
  ROW(PYL_LINK_STANDBY,              4ul),
  ROW(PYL_LINK_WAKE,                 5ul),

  /* Interrupt sources */
  ROW(PYL_IRQ_LINK_UP,               BIT(0)),
  ROW(PYL_IRQ_PEER_RESET,            BIT(1)),
  ROW(PYL_IRQ_RETRAIN,               BIT(2)),
  ROW(PYL_IRQ_MALFORMED,             BIT(3)),
  ROW(PYL_IRQ_PROTO_ERR,             BIT(4)),
  ROW(PYL_IRQ_WIDTH_CHANGE,          BIT(5)),
  ROW(PYL_IRQ_FRAME_ERR,             BIT(6)),
  ROW(PYL_IRQ_ALL,                   FIELD(6, 0)),

  /* Timers */
  ROW(PYL_TIMER_SHIFT,               0ul),
  ROW(PYL_TIMER_MASK,                FIELD(15, 0)),
  ROW(PYL_ACK_BOUND_CYCLES_SHIFT,    0ul),
  ROW(PYL_ACK_BOUND_CYCLES_MASK,     FIELD(15, 0)),
  ROW(PYL_ACK_BOUND_FLITS_SHIFT,     16ul),
  ROW(PYL_ACK_BOUND_FLITS_MASK,      FIELD(23, 16)),

  /* Counters */
  ROW(PYL_CNT_FEC_CORR0,             0ul),
  ROW(PYL_CNT_FEC_CORR1,             1ul),
  ROW(PYL_CNT_FEC_CORR2,             2ul),
  ROW(PYL_CNT_FEC_UNCORR,            3ul),
  ROW(PYL_CNT_CRC_FAIL,              4ul),
  ROW(PYL_CNT_FRAME_ERR,             5ul),
  ROW(PYL_CNT_DUP,                   6ul),
  ROW(PYL_CNT_PROTO_DROP,            7ul),
  ROW(PYL_CNT_ACK_BAD,               8ul),
  ROW(PYL_CNT_MALFORMED,             9ul),
  ROW(PYL_CNT_FIRST_MISMATCH,        10ul),
  ROW(PYL_CNT_TX_PAYLOAD,            11ul),
  ROW(PYL_CNT_TX_CONTROL,            12ul),
  ROW(PYL_CNT_TX_INIT,               13ul),
  ROW(PYL_CNT_TX_REPLAY,             14ul),
  ROW(PYL_CNT_RX_PAYLOAD,            15ul),
  ROW(PYL_CNT_RX_CONTROL,            16ul),
  ROW(PYL_CNT_RX_INIT,               17ul),
  ROW(PYL_CNT_REPLAY_TIMEOUT,        18ul),
  ROW(PYL_CNT_RETRAIN,               19ul),
  ROW(PYL_CNT_PEER_RESET,            20ul),
  ROW(PYL_CNT_WIDTH_CHANGE,          21ul),
  ROW(PYL_CNT_CREDIT_REQ,            22ul),
  ROW(PYL_CNT_LINK_UP,               23ul),
  ROW(PYL_COUNTERS,                  24ul),
};

#define ROWS      (sizeof rows / sizeof rows[0])
#define NAME_SIZE 64

/* Names the header may define beyond the rows */
static const char *const extra_names[] = {"PYL_REGS_H", "PYL_COUNTER"};

static int known_name(const char *name)
{
  size_t i;
  for (i = 0; i < ROWS; i++) {
    if (strcmp(name, rows[i].name) == 0) return 1;
  }
  for (i = 0; i < sizeof extra_names / sizeof extra_names[0]; i++) {
    if (strcmp(name, extra_names[i]) == 0) return 1;
  }
  return 0;
}

/* Every PYL_ macro of the header must be a row, so nothing goes unchecked */
static int check_names(const char *path)
{
  FILE *file;
  char  line[256];
  char  name[NAME_SIZE];
  int   errors = 0;
  int   defines = 0;

  file = fopen(path, "r");
  if (file == NULL) {
    printf("FAIL cannot open %s\n", path);
    return 1;
  }
  while (fgets(line, sizeof line, file) != NULL) {
    size_t length = 0;
    if (strncmp(line, "#define PYL_", 12) != 0) continue;
    while (length + 1 < NAME_SIZE) {
      char c = line[8 + length];
      if (!((c >= 'A' && c <= 'Z') || (c >= '0' && c <= '9') || c == '_')) break;
      name[length++] = c;
    }
    name[length] = '\0';
    defines++;
    if (!known_name(name)) {
      printf("FAIL %s defines %s, which the specification's map does not hold\n", path, name);
      errors++;
    }
  }
  fclose(file);
  if (defines == 0) {
    printf("FAIL no PYL_ definitions read from %s\n", path);
    errors++;
  }
  return errors;
}

int main(int argc, char **argv)
{
  size_t   i;
  unsigned k;
  int      errors = 0;

  for (i = 0; i < ROWS; i++) {
    if (rows[i].header != rows[i].spec) {
      printf("FAIL %s is 0x%08lX, the specification gives 0x%08lX\n", rows[i].name,
             rows[i].header, rows[i].spec);
      errors++;
    }
  }

  /* Counter k at 0x100 + 4k, the last at 0x15C */
  for (k = 0; k < 24u; k++) {
    if ((unsigned long)PYL_COUNTER(k) != 0x100ul + 4ul * k) {
      printf("FAIL PYL_COUNTER(%u) is 0x%03lX\n", k, (unsigned long)PYL_COUNTER(k));
      errors++;
    }
  }
  if ((unsigned long)PYL_COUNTER(PYL_COUNTERS - 1u) != 0x15Cul) {
    printf("FAIL the last counter is not at 0x15C\n");
    errors++;
  }

  if (argc != 2) {
    printf("FAIL usage: %s <path of pyl_regs.h>\n", argv[0]);
    errors++;
  } else {
    errors += check_names(argv[1]);
  }

  if (errors != 0) {
    printf("FAIL pyl_regs.h: %d errors\n", errors);
    return 1;
  }
  printf("PASS pyl_regs.h: %u values and 24 counter offsets match\n", (unsigned)ROWS);
  return 0;
}

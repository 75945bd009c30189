/* =============================================================================
 * pyl_tl_regs_check.c : Transaction layer register header against its map
 * ============================================================================= */

#include <stdio.h>
#include <string.h>

#include "pyl_tl_regs.h"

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
 * Values transcribed from the Poissy-LL Transaction Layer Specification, section 10
 * ============================================================================= */
static const struct row rows[] = {
  /* Offsets */
  ROW(PYL_TL_ID,                           0x000ul),
  ROW(PYL_TL_CTRL,                         0x004ul),
  ROW(PYL_TL_STATUS,                       0x008ul),
  ROW(PYL_TL_IRQ_STATUS,                   0x00Cul),
  ROW(PYL_TL_IRQ_ENABLE,                   0x010ul),
  ROW(PYL_TL_CPL_TIMEOUT,                  0x014ul),
  ROW(PYL_TL_COUNTER_BASE,                 0x100ul),

  /* Reset values */
  ROW(PYL_TL_ID_VALUE,                     0x504C5401ul),
  ROW(PYL_TL_CTRL_RESET,                   0x00000001ul),
  ROW(PYL_TL_STATUS_RESET,                 0x00000000ul),
  ROW(PYL_TL_IRQ_STATUS_RESET,             0x00000000ul),
  ROW(PYL_TL_IRQ_ENABLE_RESET,             0x00000000ul),
  ROW(PYL_TL_CPL_TIMEOUT_RESET,            0x00100000ul),
  ROW(PYL_TL_COUNTER_RESET,                0x00000000ul),

  /* CTRL */
  ROW(PYL_TL_CTRL_ENABLE_SHIFT,            0ul),
  ROW(PYL_TL_CTRL_ENABLE_MASK,             FIELD(0, 0)),

  /* STATUS */
  ROW(PYL_TL_STATUS_LINK_UP_SHIFT,         0ul),
  ROW(PYL_TL_STATUS_LINK_UP_MASK,          FIELD(0, 0)),
  ROW(PYL_TL_STATUS_SESSION_UP_SHIFT,      1ul),
  ROW(PYL_TL_STATUS_SESSION_UP_MASK,       FIELD(1, 1)),
  ROW(PYL_TL_STATUS_INIT_SENT_SHIFT,       2ul),
  ROW(PYL_TL_STATUS_INIT_SENT_MASK,        FIELD(2, 2)),
  ROW(PYL_TL_STATUS_INIT_RECEIVED_SHIFT,   3ul),
  ROW(PYL_TL_STATUS_INIT_RECEIVED_MASK,    FIELD(3, 3)),
  ROW(PYL_TL_STATUS_DRAINING_SHIFT,        4ul),
  ROW(PYL_TL_STATUS_DRAINING_MASK,         FIELD(4, 4)),
  ROW(PYL_TL_STATUS_TAGS_USED_SHIFT,       8ul),
  ROW(PYL_TL_STATUS_TAGS_USED_MASK,        FIELD(15, 8)),
  ROW(PYL_TL_STATUS_MGR_OUTSTANDING_SHIFT, 16ul),
  ROW(PYL_TL_STATUS_MGR_OUTSTANDING_MASK,  FIELD(23, 16)),

  /* Interrupt sources */
  ROW(PYL_TL_IRQ_SESSION_UP,               BIT(0)),
  ROW(PYL_TL_IRQ_SESSION_END,              BIT(1)),
  ROW(PYL_TL_IRQ_TIMEOUT,                  BIT(2)),
  ROW(PYL_TL_IRQ_P_FAILED,                 BIT(3)),
  ROW(PYL_TL_IRQ_PROTO_ERR,                BIT(4)),
  ROW(PYL_TL_IRQ_P_LOST,                   BIT(5)),
  ROW(PYL_TL_IRQ_ALL,                      FIELD(5, 0)),

  /* Completion timeout */
  ROW(PYL_TL_CPL_TIMEOUT_SHIFT,            0ul),
  ROW(PYL_TL_CPL_TIMEOUT_MASK,             FIELD(23, 0)),

  /* Counters */
  ROW(PYL_TL_CNT_P_SENT,                   0ul),
  ROW(PYL_TL_CNT_NP_SENT,                  1ul),
  ROW(PYL_TL_CNT_CPL_SENT,                 2ul),
  ROW(PYL_TL_CNT_P_RECEIVED,               3ul),
  ROW(PYL_TL_CNT_NP_RECEIVED,              4ul),
  ROW(PYL_TL_CNT_CPL_RECEIVED,             5ul),
  ROW(PYL_TL_CNT_TXN_DONE,                 6ul),
  ROW(PYL_TL_CNT_SLVERR,                   7ul),
  ROW(PYL_TL_CNT_DECERR,                   8ul),
  ROW(PYL_TL_CNT_TIMEOUT,                  9ul),
  ROW(PYL_TL_CNT_UNEXPECTED,               10ul),
  ROW(PYL_TL_CNT_NO_SESSION,               11ul),
  ROW(PYL_TL_CNT_ABORTED,                  12ul),
  ROW(PYL_TL_CNT_MALFORMED,                13ul),
  ROW(PYL_TL_CNT_P_FAILED,                 14ul),
  ROW(PYL_TL_CNT_P_LOST,                   15ul),
  ROW(PYL_TL_CNT_OVERDRAW,                 16ul),
  ROW(PYL_TL_CNT_SESSION_START,            17ul),
  ROW(PYL_TL_CNT_SESSION_END,              18ul),
  ROW(PYL_TL_COUNTERS,                     19ul),
};

#define ROWS      (sizeof rows / sizeof rows[0])
#define NAME_SIZE 64

/* Names the header may define beyond the rows */
static const char *const extra_names[] = {"PYL_TL_REGS_H", "PYL_TL_COUNTER"};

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

  /* Counter k at 0x100 + 4k, the last at 0x148 */
  for (k = 0; k < 19u; k++) {
    if ((unsigned long)PYL_TL_COUNTER(k) != 0x100ul + 4ul * k) {
      printf("FAIL PYL_TL_COUNTER(%u) is 0x%03lX\n", k, (unsigned long)PYL_TL_COUNTER(k));
      errors++;
    }
  }
  if ((unsigned long)PYL_TL_COUNTER(PYL_TL_COUNTERS - 1u) != 0x148ul) {
    printf("FAIL the last counter is not at 0x148\n");
    errors++;
  }

  if (argc != 2) {
    printf("FAIL usage: %s <path of pyl_tl_regs.h>\n", argv[0]);
    errors++;
  } else {
    errors += check_names(argv[1]);
  }

  if (errors != 0) {
    printf("FAIL pyl_tl_regs.h: %d errors\n", errors);
    return 1;
  }
  printf("PASS pyl_tl_regs.h: %u values and 19 counter offsets match\n", (unsigned)ROWS);
  return 0;
}

#include <stdio.h>
#include <string.h>

#include "../../include/cmg_sync.h"

#ifdef __cplusplus
extern "C" {
#endif

struct header_entry {
  const char *name;
  unsigned long long value;
  int queried;
};

#define ENTRY(x) {#x, (unsigned long long)(x), 0}

static struct header_entry entries[] = {
    ENTRY(CMG_PAGE_SIZE),
    ENTRY(CMG_NUM_WINDOWS),
    ENTRY(CMG_NUM_NEXT),
    ENTRY(CMG_WINDOW_STRIDE),
    ENTRY(CMG_WINDOW(5)),
    ENTRY(CMG_WIN_ARG0),
    ENTRY(CMG_WIN_ARG1),
    ENTRY(CMG_WIN_LOCK_ACQ),
    ENTRY(CMG_WIN_LOCK_REL),
    ENTRY(CMG_WIN_AMO),
    ENTRY(CMG_WIN_WAIT_ADDR),
    ENTRY(CMG_WIN_RANGE_ADD),
    ENTRY(CMG_WIN_RANGE_BEGIN),
    ENTRY(CMG_WIN_RANGE_END),
    ENTRY(CMG_WIN_BARRIER),
    ENTRY(CMG_WIN_STATUS),
    ENTRY(CMG_WIN_RESULT),
    ENTRY(CMG_WIN_WAIT),
    ENTRY(CMG_PAGE_IRQ_STATUS),
    ENTRY(CMG_PAGE_IRQ_ENABLE),
    ENTRY(CMG_PAGE_TILE_INFO),
    ENTRY(CMG_LOCK_ADDR_SHIFT),
    ENTRY(CMG_LOCK_ADDR_MASK),
    ENTRY(CMG_LOCK_SHARED),
    ENTRY(CMG_REL_CLEAR_POISON),
    ENTRY(CMG_SYNC_ADDR_SHIFT),
    ENTRY(CMG_SYNC_ADDR_MASK),
    ENTRY(CMG_AMO_OP_SHIFT),
    ENTRY(CMG_AMO_OP_MASK),
    ENTRY(CMG_SIZE_SHIFT),
    ENTRY(CMG_SIZE_MASK),
    ENTRY(CMG_SIZE_32),
    ENTRY(CMG_SIZE_64),
    ENTRY(CMG_WAKE_SHIFT),
    ENTRY(CMG_WAKE_MASK),
    ENTRY(CMG_SLICE_SYNC_BYTES),
    ENTRY(CMG_RANGE_BASE_SHIFT),
    ENTRY(CMG_RANGE_BASE_MASK),
    ENTRY(CMG_RANGE_DOMAIN_SHIFT),
    ENTRY(CMG_RANGE_DOMAIN_MASK),
    ENTRY(CMG_RANGE_SIZE_MAX),
    ENTRY(CMG_RANGE_MAX_ITEMS),
    ENTRY(CMG_DOMAINS_PER_SLICE),
    ENTRY(CMG_BARRIER_ID_SHIFT),
    ENTRY(CMG_BARRIER_ID_MASK),
    ENTRY(CMG_BARRIER_MEMBERS_SHIFT),
    ENTRY(CMG_BARRIER_MEMBERS_MASK),
    ENTRY(CMG_BARRIERS_PER_SLICE),
    ENTRY(CMG_STATUS_CODE_SHIFT),
    ENTRY(CMG_STATUS_CODE_MASK),
    ENTRY(CMG_STATUS_POISON),
    ENTRY(CMG_STATUS_HOLD),
    ENTRY(CMG_STATUS_SHARED),
    ENTRY(CMG_ST_IDLE),
    ENTRY(CMG_ST_PENDING),
    ENTRY(CMG_ST_OK),
    ENTRY(CMG_ST_MISMATCH),
    ENTRY(CMG_ST_FULL),
    ENTRY(CMG_ST_ECC),
    ENTRY(CMG_ST_NO_NEXT),
    ENTRY(CMG_ST_DUP_LOCK),
    ENTRY(CMG_ST_NOT_HELD),
    ENTRY(CMG_ST_MISUSE),
    ENTRY(CMG_ST_UNSUPPORTED),
    ENTRY(CMG_AMO_LOAD),
    ENTRY(CMG_AMO_SWAP),
    ENTRY(CMG_AMO_ADD),
    ENTRY(CMG_AMO_AND),
    ENTRY(CMG_AMO_OR),
    ENTRY(CMG_AMO_XOR),
    ENTRY(CMG_AMO_SMIN),
    ENTRY(CMG_AMO_SMAX),
    ENTRY(CMG_AMO_UMIN),
    ENTRY(CMG_AMO_UMAX),
    ENTRY(CMG_AMO_CAS),
    ENTRY(CMG_WAKE_NONE),
    ENTRY(CMG_WAKE_ONE),
    ENTRY(CMG_WAKE_ALL),
    ENTRY(CMG_WAKE_RESERVED),
    ENTRY(CMG_IRQ_LEASE),
    ENTRY(CMG_IRQ_ERROR),
    ENTRY(CMG_IRQ_DOORBELL),
    ENTRY(CMG_TILE_INFO_ID_SHIFT),
    ENTRY(CMG_TILE_INFO_ID_MASK),
    ENTRY(CMG_TILE_INFO_TILES_SHIFT),
    ENTRY(CMG_TILE_INFO_TILES_MASK),
    ENTRY(CMG_TILE_INFO_WINDOWS_SHIFT),
    ENTRY(CMG_TILE_INFO_WINDOWS_MASK),
    ENTRY(CMG_TILE_INFO_NEXT_SHIFT),
    ENTRY(CMG_TILE_INFO_NEXT_MASK),
    ENTRY(CMG_CMD_AMO(0x1ABCD, 10, 1, 2)),
    ENTRY(CMG_CMD_WAIT(0x0F0F4, 0)),
    ENTRY(CMG_CMD_RANGE(0xA987654321ull, 27)),
    ENTRY(CMG_CMD_BARRIER(0x1C5, 64)),
    ENTRY(CMG_STATUS_CODE(0x3Aull)),
    ENTRY(CMG_CSR_ID),
    ENTRY(CMG_CSR_VERSION),
    ENTRY(CMG_CSR_BUILD),
    ENTRY(CMG_CSR_INIT_STATUS),
    ENTRY(CMG_CSR_LEASE_LIMIT),
    ENTRY(CMG_CSR_RECOVERY),
    ENTRY(CMG_CSR_NACK_BACKOFF),
    ENTRY(CMG_CSR_ERR_TARGET),
    ENTRY(CMG_CSR_DOORBELL),
    ENTRY(CMG_CSR_ECC_ADDR),
    ENTRY(CMG_CSR_ECC_MASK_LO),
    ENTRY(CMG_CSR_ECC_MASK_HI),
    ENTRY(CMG_CSR_ECC_CTRL),
    ENTRY(CMG_CSR_ERRLOG_STATUS),
    ENTRY(CMG_CSR_ERRLOG_DATA0),
    ENTRY(CMG_CSR_ERRLOG_DATA1),
    ENTRY(CMG_CSR_ERRLOG_POP),
    ENTRY(CMG_CSR_COUNTER_CLEAR),
    ENTRY(CMG_CSR_SLICE_BASE),
    ENTRY(CMG_CSR_SLICE_STRIDE),
    ENTRY(CMG_CSR_SLICE(7)),
    ENTRY(CMG_CNT_ACQ),
    ENTRY(CMG_CNT_ACQ_CONTENDED),
    ENTRY(CMG_CNT_RANGE_BLOCKED),
    ENTRY(CMG_CNT_AMO),
    ENTRY(CMG_CNT_WAIT),
    ENTRY(CMG_CNT_BARRIER),
    ENTRY(CMG_CNT_WAIT_SUM_LO),
    ENTRY(CMG_CNT_WAIT_SUM_HI),
    ENTRY(CMG_CNT_WAIT_MAX),
    ENTRY(CMG_CNT_ACQ_SHARED),
    ENTRY(CMG_CNT_DRAIN_GRANT),
    ENTRY(CMG_CNT_CHI_OP),
    ENTRY(CMG_CNT_CHI_ERR),
    ENTRY(CMG_ID_VALUE),
    ENTRY(CMG_VERSION_VALUE),
    ENTRY(CMG_BUILD_TILES_SHIFT),
    ENTRY(CMG_BUILD_TILES_MASK),
    ENTRY(CMG_BUILD_MESH_X_SHIFT),
    ENTRY(CMG_BUILD_MESH_X_MASK),
    ENTRY(CMG_BUILD_MESH_Y_SHIFT),
    ENTRY(CMG_BUILD_MESH_Y_MASK),
    ENTRY(CMG_BUILD_SLICES_SHIFT),
    ENTRY(CMG_BUILD_SLICES_MASK),
    ENTRY(CMG_INIT_LOCK_TABLES),
    ENTRY(CMG_INIT_SYNC_MEMORY),
    ENTRY(CMG_RECOVERY_POISON),
    ENTRY(CMG_NACK_BACKOFF_MASK),
    ENTRY(CMG_NACK_BACKOFF_RESET),
    ENTRY(CMG_TILE_MASK),
    ENTRY(CMG_ECC_CTRL_CHECK_MASK),
    ENTRY(CMG_ECC_CTRL_ARM),
    ENTRY(CMG_ERRLOG_HELD_SHIFT),
    ENTRY(CMG_ERRLOG_HELD_MASK),
    ENTRY(CMG_ERRLOG_DROPPED_SHIFT),
    ENTRY(CMG_ERRLOG_DROPPED_MASK),
    ENTRY(CMG_ERR_ADDR_SHIFT),
    ENTRY(CMG_ERR_ADDR_MASK),
    ENTRY(CMG_ERR_SLICE_SHIFT),
    ENTRY(CMG_ERR_SLICE_MASK),
    ENTRY(CMG_ERR_TILE_SHIFT),
    ENTRY(CMG_ERR_TILE_MASK),
    ENTRY(CMG_ERR_CODE_SHIFT),
    ENTRY(CMG_ERR_CODE_MASK),
    ENTRY(CMG_LEASE_RANGE_DOMAIN_SHIFT),
    ENTRY(CMG_LEASE_RANGE_DOMAIN_MASK),
    ENTRY(CMG_LEASE_RANGE_WINDOW_SHIFT),
    ENTRY(CMG_LEASE_RANGE_WINDOW_MASK),
    ENTRY(CMG_LEASE_STEP_SHIFT),
    ENTRY(CMG_ERR_NONE),
    ENTRY(CMG_ERR_POISON_EVICTED),
    ENTRY(CMG_ERR_ECC_CORRECTED),
    ENTRY(CMG_ERR_ECC_FATAL),
    ENTRY(CMG_ERR_LEASE_EXPIRED),
    ENTRY(CMG_ERR_WAKE_DROPPED),
    ENTRY(CMG_ERR_CHI_REFUSED),
    ENTRY(CMG_ERR_CHI_ECC_CORRECTED),
    ENTRY(CMG_ERR_CHI_ECC_FATAL),
};

#define NUM_ENTRIES ((int)(sizeof(entries) / sizeof(entries[0])))

/* value of one header expression, by its spelling in the table */
long long cmg_header_value(const char *name, int *found) {
  int i;

  for (i = 0; i < NUM_ENTRIES; i++) {
    if (strcmp(entries[i].name, name) == 0) {
      entries[i].queried = 1;
      *found = 1;
      return (long long)entries[i].value;
    }
  }
  *found = 0;
  return 0;
}

/* table entries the testbench never compared */
int cmg_header_unqueried(void) {
  int i;
  int missing = 0;

  for (i = 0; i < NUM_ENTRIES; i++) {
    if (!entries[i].queried) {
      printf("header entry not compared: %s\n", entries[i].name);
      missing++;
    }
  }
  return missing;
}

static int table_has(const char *macro, int function_like) {
  int i;
  size_t length = strlen(macro);

  for (i = 0; i < NUM_ENTRIES; i++) {
    if (strncmp(entries[i].name, macro, length) != 0) {
      continue;
    }
    if (function_like ? entries[i].name[length] == '(' : entries[i].name[length] == '\0') {
      return 1;
    }
  }
  return 0;
}

/* a header macro with no table entry fails, so no constant goes unchecked */
int cmg_header_untabled(const char *path) {
  FILE *file;
  char line[512];
  char macro[128];
  int missing = 0;
  int defines = 0;

  file = fopen(path, "r");
  if (file == NULL) {
    printf("cannot open %s\n", path);
    return -1;
  }

  while (fgets(line, sizeof(line), file) != NULL) {
    size_t length = 0;
    const char *text = line;

    if (strncmp(text, "#define ", 8) != 0) {
      continue;
    }
    text += 8;
    while (text[length] == '_' || (text[length] >= 'A' && text[length] <= 'Z') ||
           (text[length] >= '0' && text[length] <= '9')) {
      length++;
    }
    if (length == 0 || length >= sizeof(macro)) {
      continue;
    }
    memcpy(macro, text, length);
    macro[length] = '\0';

    if (strcmp(macro, "CMG_SYNC_H") == 0) {
      continue;
    }
    defines++;
    if (!table_has(macro, text[length] == '(')) {
      printf("header macro without a check: %s\n", macro);
      missing++;
    }
  }
  fclose(file);

  if (defines == 0) {
    printf("no macros found in %s\n", path);
    return -1;
  }
  return missing;
}

/* lock hashes, written from the interface formulas */
int cmg_ref_lock_slice_hash(long long address) {
  unsigned long long a = (unsigned long long)address;
  unsigned hash = 0;
  int lsb;

  for (lsb = 3; lsb <= 36; lsb += 3) {
    hash ^= (unsigned)(a >> lsb) & 0x7u;
  }
  hash ^= (unsigned)(a >> 39) & 0x1u;
  return (int)hash;
}

int cmg_ref_lock_set(long long address) {
  unsigned long long a = (unsigned long long)address;
  unsigned set;

  set = (unsigned)(a >> 6) & 0xFFu;
  set ^= (unsigned)(a >> 14) & 0xFFu;
  set ^= (unsigned)(a >> 22) & 0xFFu;
  set ^= (unsigned)(a >> 30) & 0xFFu;
  set ^= (unsigned)(a >> 38) & 0x3u;
  return (int)set;
}

#ifdef __cplusplus
}
#endif

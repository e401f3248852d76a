#include <stddef.h>
#include <string.h>

#include "../../../sw/rfdr_regs.h"

/* Verilator builds this file as C++, so the exports keep C linkage for the DPI imports */
#ifdef __cplusplus
extern "C" {
#endif

struct field {
  const char *name;
  unsigned value;
};

static const struct field fields[] = {
    {"ID", RFDR_ID_OFFSET},
    {"CONFIG", RFDR_CONFIG_OFFSET},
    {"CTRL", RFDR_CTRL_OFFSET},
    {"STATUS", RFDR_STATUS_OFFSET},
    {"SQ_BASE", RFDR_SQ_BASE_OFFSET},
    {"SQ_SIZE", RFDR_SQ_SIZE_OFFSET},
    {"SQ_TAIL", RFDR_SQ_TAIL_OFFSET},
    {"SQ_HEAD", RFDR_SQ_HEAD_OFFSET},
    {"CQ_BASE", RFDR_CQ_BASE_OFFSET},
    {"CQ_SIZE", RFDR_CQ_SIZE_OFFSET},
    {"CQ_HEAD", RFDR_CQ_HEAD_OFFSET},
    {"CQ_TAIL", RFDR_CQ_TAIL_OFFSET},
    {"MODE", RFDR_MODE_OFFSET},
    {"GROUP_COMMIT", RFDR_GROUP_COMMIT_OFFSET},
    {"EPOCH", RFDR_EPOCH_OFFSET},
    {"NEXT_LSN", RFDR_NEXT_LSN_OFFSET},
    {"HEAD", RFDR_HEAD_OFFSET},
    {"CKPT_BLOCK", RFDR_CKPT_BLOCK_OFFSET},
    {"CKPT_LSN", RFDR_CKPT_LSN_OFFSET},
    {"CKPT_EPOCH", RFDR_CKPT_EPOCH_OFFSET},
    {"BBT_INDEX", RFDR_BBT_INDEX_OFFSET},
    {"BBT_LOGICAL", RFDR_BBT_LOGICAL_OFFSET},
    {"BBT_SPARE", RFDR_BBT_SPARE_OFFSET},
    {"IRQ_STATUS", RFDR_IRQ_STATUS_OFFSET},
    {"IRQ_ENABLE", RFDR_IRQ_ENABLE_OFFSET},
    {"ERR_CODE", RFDR_ERR_CODE_OFFSET},
    {"ERR_ADDR", RFDR_ERR_ADDR_OFFSET},
    {"ID_VALUE", RFDR_ID_VALUE},
    {"CTRL_ENABLE", RFDR_CTRL_ENABLE_MASK},
    {"STATUS_QUIESCED", RFDR_STATUS_QUIESCED_MASK},
    {"STATUS_MEDIA_FAULT", RFDR_STATUS_MEDIA_FAULT_MASK},
    {"STATUS_LOG_FULL", RFDR_STATUS_LOG_FULL_MASK},
    {"STATUS_SCANNING", RFDR_STATUS_SCANNING_MASK},
    {"STATUS_SQ_STOPPED", RFDR_STATUS_SQ_STOPPED_MASK},
    {"IRQ_COMPLETION", RFDR_IRQ_COMPLETION},
    {"IRQ_DESC_ERROR", RFDR_IRQ_DESC_ERROR},
    {"IRQ_WRITE_ERROR", RFDR_IRQ_WRITE_ERROR},
    {"IRQ_LOG_FULL", RFDR_IRQ_LOG_FULL},
    {"IRQ_MEDIA_FAULT", RFDR_IRQ_MEDIA_FAULT},
    {"IRQ_BAD_BLOCK", RFDR_IRQ_BAD_BLOCK},
    {"IRQ_CKPT_REFUSED", RFDR_IRQ_CKPT_REFUSED},
    {"IRQ_SCAN_DONE", RFDR_IRQ_SCAN_DONE},
    {"ERR_DESC_READ", RFDR_ERR_DESC_READ},
    {"ERR_HOST_WRITE", RFDR_ERR_HOST_WRITE},
};

/* 1 and the value when the header defines the name, else 0 */
int rfdr_header_value(const char *name, unsigned *value) {
  for (size_t i = 0; i < sizeof fields / sizeof fields[0]; i++) {
    if (strcmp(fields[i].name, name) == 0) {
      *value = fields[i].value;
      return 1;
    }
  }
  return 0;
}

int rfdr_header_count(void) { return (int)(sizeof fields / sizeof fields[0]); }

#ifdef __cplusplus
}
#endif

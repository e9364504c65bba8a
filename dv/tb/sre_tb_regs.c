/* =============================================================================
 * sre_tb_regs.c : register offsets and fields for the testbench
 * =============================================================================
 */
#include <string.h>

#include "sre_regs.h"

/* -----------------------------------------------------------------------------
 * Name tables
 * -----------------------------------------------------------------------------
 */
typedef struct {
  const char *name;
  unsigned    value;
} sre_tb_entry_t;

static const sre_tb_entry_t registers[] = {
    {"ID",                SRE_REG_ID},
    {"VERSION",           SRE_REG_VERSION},
    {"CTRL",              SRE_REG_CTRL},
    {"STATUS",            SRE_REG_STATUS},
    {"EPOCH",             SRE_REG_EPOCH},
    {"IRQ_STATUS",        SRE_REG_IRQ_STATUS},
    {"IRQ_ENABLE",        SRE_REG_IRQ_ENABLE},
    {"IRQ_PENDING",       SRE_REG_IRQ_PENDING},
    {"CFG_MODE",          SRE_REG_CFG_MODE},
    {"CFG_EPOCH_LEN",     SRE_REG_CFG_EPOCH_LEN},
    {"ACT_MODE",          SRE_REG_ACT_MODE},
    {"ACT_EPOCH_LEN",     SRE_REG_ACT_EPOCH_LEN},
    {"GEOMETRY",          SRE_REG_GEOMETRY},
    {"SLOT_BASE_LO",      SRE_REG_SLOT_BASE_LO},
    {"SLOT_BASE_HI",      SRE_REG_SLOT_BASE_HI},
    {"SLOT_STRIDE",       SRE_REG_SLOT_STRIDE},
    {"RING_COUNT",        SRE_REG_RING_COUNT},
    {"COMP_BASE_LO",      SRE_REG_COMP_BASE_LO},
    {"COMP_BASE_HI",      SRE_REG_COMP_BASE_HI},
    {"PRODUCER",          SRE_REG_PRODUCER},
    {"CONSUMER",          SRE_REG_CONSUMER},
    {"FAIL_EPOCH",        SRE_REG_FAIL_EPOCH},
    {"FAIL_SLOT",         SRE_REG_FAIL_SLOT},
    {"CLOSED_EPOCH",      SRE_REG_CLOSED_EPOCH},
    {"CLOSED_RECORDS",    SRE_REG_CLOSED_RECORDS},
    {"CLOSED_FILTERED",   SRE_REG_CLOSED_FILTERED},
    {"CLOSED_BYTES_LO",   SRE_REG_CLOSED_BYTES_LO},
    {"CLOSED_BYTES_HI",   SRE_REG_CLOSED_BYTES_HI},
    {"MATRIX_BASE",       SRE_REG_MATRIX_BASE},
    {"CNT_RECORDS",       SRE_REG_CNT_LO(SRE_CNT_RECORDS)},
    {"CNT_FILTERED",      SRE_REG_CNT_LO(SRE_CNT_FILTERED)},
    {"CNT_QUERIES",       SRE_REG_CNT_LO(SRE_CNT_QUERIES)},
    {"CNT_EVICTIONS",     SRE_REG_CNT_LO(SRE_CNT_EVICTIONS)},
    {"CNT_VPLUS_SAT",     SRE_REG_CNT_LO(SRE_CNT_VPLUS_SAT)},
    {"CNT_LIGHT_SAT",     SRE_REG_CNT_LO(SRE_CNT_LIGHT_SAT)},
    {"CNT_DEFERRED",      SRE_REG_CNT_LO(SRE_CNT_DEFERRED)},
    {"CNT_EXPORTED",      SRE_REG_CNT_LO(SRE_CNT_EXPORTED)},
    {"CNT_DROPPED",       SRE_REG_CNT_LO(SRE_CNT_DROPPED)},
    {"CNT_EXPORT_ERRORS", SRE_REG_CNT_LO(SRE_CNT_EXPORT_ERRORS)},
};

static const sre_tb_entry_t fields[] = {
    {"CTRL_SWAP",          SRE_CTRL_SWAP},
    {"CTRL_ARM",           SRE_CTRL_ARM},
    {"CTRL_EXPORT_ENABLE", SRE_CTRL_EXPORT_EN},
    {"CTRL_LIGHT_ENABLE",  SRE_CTRL_LIGHT_EN},
    {"STATUS_READY",       SRE_STATUS_READY},
    {"STATUS_BANK",        SRE_STATUS_BANK},
    {"STATUS_PENDING",     SRE_STATUS_PENDING},
    {"STATUS_BUSY",        SRE_STATUS_BUSY},
    {"STATUS_ARMED",       SRE_STATUS_ARMED},
    {"STATUS_WAITING",     SRE_STATUS_WAITING},
    {"STATUS_GENERATION",  SRE_STATUS_GEN_MASK},
    {"IRQ_EPOCH_CLOSED",   SRE_IRQ_EPOCH_CLOSED},
    {"IRQ_EXPORT_DONE",    SRE_IRQ_EXPORT_DONE},
    {"IRQ_DATA_ERROR",     SRE_IRQ_DATA_ERROR},
    {"IRQ_COMP_ERROR",     SRE_IRQ_COMP_ERROR},
    {"MODE_KEY",           SRE_MODE_KEY_MASK},
    {"MODE_COUNT",         SRE_MODE_COUNT_MASK},
    {"MODE_LAMBDA",        SRE_MODE_LAMBDA_MASK},
};

static const sre_tb_entry_t *find(const sre_tb_entry_t *table, unsigned count, const char *name)
{
  unsigned i;
  for (i = 0; i < count; i++)
    if (strcmp(table[i].name, name) == 0) return &table[i];
  return 0;
}

/* -----------------------------------------------------------------------------
 * DPI-C exports
 * -----------------------------------------------------------------------------
 */
/* the simulator may build this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

int      sre_tb_reg(const char *name);
unsigned sre_tb_mask(const char *name);

/* byte offset of a register, -1 when the name is unknown */
int sre_tb_reg(const char *name)
{
  const sre_tb_entry_t *entry = find(registers, sizeof registers / sizeof registers[0], name);
  return entry ? (int)entry->value : -1;
}

/* mask of a register field, zero when the name is unknown */
unsigned sre_tb_mask(const char *name)
{
  const sre_tb_entry_t *entry = find(fields, sizeof fields / sizeof fields[0], name);
  return entry ? entry->value : 0u;
}

#ifdef __cplusplus
}
#endif

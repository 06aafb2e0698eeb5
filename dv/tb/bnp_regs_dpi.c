/* Register offsets and constants of bnp_regs.h for the testbench */
#include <stdint.h>
#include <string.h>

#include "bnp_regs.h"

#define NO_ENTRY 0xFFFFFFFFu

struct entry {
  const char *name;
  uint32_t value;
};

static const struct entry fixed[] = {
    {"TENANTS", BNP_TENANTS},
    {"WINDOWS", BNP_WINDOWS},
    {"PAGE_BYTES", BNP_PAGE_BYTES},
    {"ID", BNP_ID},
    {"ID_VALUE", BNP_ID_VALUE},
    {"CONFIG", BNP_CONFIG},
    {"CONFIG_LANES_SHIFT", BNP_CONFIG_LANES_SHIFT},
    {"CONFIG_LANES_MASK", BNP_CONFIG_LANES_MASK},
    {"CONFIG_STREAMS_SHIFT", BNP_CONFIG_STREAMS_SHIFT},
    {"CONFIG_STREAMS_MASK", BNP_CONFIG_STREAMS_MASK},
    {"CONFIG_TENANTS_SHIFT", BNP_CONFIG_TENANTS_SHIFT},
    {"CONFIG_TENANTS_MASK", BNP_CONFIG_TENANTS_MASK},
    {"CONFIG_MINOR_SHIFT", BNP_CONFIG_MINOR_SHIFT},
    {"CONFIG_MINOR_MASK", BNP_CONFIG_MINOR_MASK},
    {"CONFIG_MAJOR_SHIFT", BNP_CONFIG_MAJOR_SHIFT},
    {"CONFIG_MAJOR_MASK", BNP_CONFIG_MAJOR_MASK},
    {"RELEASE_MAJOR", BNP_RELEASE_MAJOR},
    {"RELEASE_MINOR", BNP_RELEASE_MINOR},
    {"STATUS", BNP_STATUS},
    {"STATUS_IDLE", BNP_STATUS_IDLE},
    {"STATUS_QUIET", BNP_STATUS_QUIET},
    {"STATUS_WAIT_OVERRUN", BNP_STATUS_WAIT_OVERRUN},
    {"QUANTUM", BNP_QUANTUM},
    {"QUANTUM_RESET", BNP_QUANTUM_RESET},
    {"CYCLES_LO", BNP_CYCLES_LO},
    {"CYCLES_HI", BNP_CYCLES_HI},
    {"TENANT_ENABLE", BNP_TENANT_ENABLE},
    {"DRAIN", BNP_DRAIN},
    {"ABORT", BNP_ABORT},
    {"RESET", BNP_RESET},
    {"DRAINED", BNP_DRAINED},
    {"HALTED", BNP_HALTED},
    {"IN_RESET", BNP_IN_RESET},
    {"WEIGHT_RWEIGHT_SHIFT", BNP_WEIGHT_RWEIGHT_SHIFT},
    {"BUCKET_LIMIT_EN", BNP_BUCKET_LIMIT_EN},
    {"WIN_READ_EN", BNP_WIN_READ_EN},
    {"WIN_WRITE_EN", BNP_WIN_WRITE_EN},
    {"DRING_BASE_LO", BNP_DRING_BASE_LO},
    {"DRING_BASE_HI", BNP_DRING_BASE_HI},
    {"DRING_SIZE", BNP_DRING_SIZE},
    {"DRING_HEAD", BNP_DRING_HEAD},
    {"DRING_TAIL", BNP_DRING_TAIL},
    {"CRING_BASE_LO", BNP_CRING_BASE_LO},
    {"CRING_BASE_HI", BNP_CRING_BASE_HI},
    {"CRING_SIZE", BNP_CRING_SIZE},
    {"CRING_PROD", BNP_CRING_PROD},
    {"CRING_CONS", BNP_CRING_CONS},
    {"INT_STATUS", BNP_INT_STATUS},
    {"INT_ENABLE", BNP_INT_ENABLE},
    {"INT_CPL", BNP_INT_CPL},
    {"INT_ERR", BNP_INT_ERR},
    {"ERR_STATUS", BNP_ERR_STATUS},
    {"ERR_DB_RANGE", BNP_ERR_DB_RANGE},
    {"ERR_DB_OVERRUN", BNP_ERR_DB_OVERRUN},
    {"ERR_CONS_RANGE", BNP_ERR_CONS_RANGE},
    {"ERR_JOB_ERROR", BNP_ERR_JOB_ERROR},
    {"ERR_CPL_WRITE", BNP_ERR_CPL_WRITE},
    {"ARRAY_CYCLES_LO", BNP_ARRAY_CYCLES_LO},
    {"ARRAY_CYCLES_HI", BNP_ARRAY_CYCLES_HI},
    {"READ_BYTES_LO", BNP_READ_BYTES_LO},
    {"READ_BYTES_HI", BNP_READ_BYTES_HI},
    {"WRITE_BYTES_LO", BNP_WRITE_BYTES_LO},
    {"WRITE_BYTES_HI", BNP_WRITE_BYTES_HI},
    {"JOBS_LO", BNP_JOBS_LO},
    {"JOBS_HI", BNP_JOBS_HI},
    {"ERRORS_LO", BNP_ERRORS_LO},
    {"ERRORS_HI", BNP_ERRORS_HI},
    {"DENIALS_LO", BNP_DENIALS_LO},
    {"DENIALS_HI", BNP_DENIALS_HI},
    {"JOB_DESC_BYTES", BNP_JOB_DESC_BYTES},
    {"MODEL_HDR_BYTES", BNP_MODEL_HDR_BYTES},
    {"LAYER_DESC_BYTES", BNP_LAYER_DESC_BYTES},
    {"CPL_BYTES", BNP_CPL_BYTES},
    {"COL_BYTES", BNP_COL_BYTES},
    {"CELL_BYTES", BNP_CELL_BYTES},
    {"MODEL_MAGIC", BNP_MODEL_MAGIC},
    {"ST_OK", BNP_ST_OK},
    {"ST_DESC", BNP_ST_DESC},
    {"ST_WINDOW", BNP_ST_WINDOW},
    {"ST_BUS", BNP_ST_BUS},
    {"ST_FORMAT", BNP_ST_FORMAT},
    {"ST_ABORTED", BNP_ST_ABORTED},
#ifdef BNP_ENGINES
    {"ENGINES", BNP_ENGINES},
    {"ENGINES_VALUE", BNP_ENGINES_VALUE},
#endif
};

#ifdef __cplusplus
extern "C" uint32_t bnp_regs_value(const char *name, uint32_t first, uint32_t second);
#endif

uint32_t bnp_regs_value(const char *name, uint32_t first, uint32_t second) {
  if (strcmp(name, "TENANT_PAGE") == 0) return BNP_TENANT_PAGE(first);
  if (strcmp(name, "WEIGHT") == 0) return BNP_WEIGHT(first);
  if (strcmp(name, "BUCKET_RATE") == 0) return BNP_BUCKET_RATE(first);
  if (strcmp(name, "BUCKET_DEPTH") == 0) return BNP_BUCKET_DEPTH(first);
  if (strcmp(name, "WIN_BASE_LO") == 0) return BNP_WIN_BASE_LO(first, second);
  if (strcmp(name, "WIN_BASE_HI") == 0) return BNP_WIN_BASE_HI(first, second);
  if (strcmp(name, "WIN_LIMIT_LO") == 0) return BNP_WIN_LIMIT_LO(first, second);
  if (strcmp(name, "WIN_LIMIT_HI") == 0) return BNP_WIN_LIMIT_HI(first, second);
  for (unsigned index = 0; index < sizeof fixed / sizeof fixed[0]; index++) {
    if (strcmp(name, fixed[index].name) == 0) return fixed[index].value;
  }
  return NO_ENTRY;
}

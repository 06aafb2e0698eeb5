/* Besra-NPU register map and memory record layouts, as seen by software. */
#ifndef BNP_REGS_H
#define BNP_REGS_H

#include <stdint.h>

#define BNP_TENANTS 16u
#define BNP_WINDOWS 4u
#define BNP_PAGE_BYTES 0x1000u
#define BNP_TENANT_PAGE(t) (BNP_PAGE_BYTES * ((uint32_t)(t) + 1u))

/* Global page */
#define BNP_ID 0x000u
#define BNP_ID_VALUE 0x55504E42u
#define BNP_CONFIG 0x004u
#define BNP_CONFIG_LANES_SHIFT 0u
#define BNP_CONFIG_LANES_MASK (0xFFu << 0)
#define BNP_CONFIG_STREAMS_SHIFT 8u
#define BNP_CONFIG_STREAMS_MASK (0xFFu << 8)
#define BNP_CONFIG_TENANTS_SHIFT 16u
#define BNP_CONFIG_TENANTS_MASK (0xFFu << 16)
#define BNP_CONFIG_MINOR_SHIFT 24u
#define BNP_CONFIG_MINOR_MASK (0xFu << 24)
#define BNP_CONFIG_MAJOR_SHIFT 28u
#define BNP_CONFIG_MAJOR_MASK (0xFu << 28)
#define BNP_RELEASE_MAJOR 1u
#define BNP_RELEASE_MINOR 0u
#define BNP_STATUS 0x008u
#define BNP_STATUS_IDLE (1u << 0)
#define BNP_STATUS_QUIET (1u << 1)
#define BNP_STATUS_WAIT_OVERRUN (1u << 2)
#define BNP_QUANTUM 0x00Cu
#define BNP_QUANTUM_MASK 0x00FFFFFFu
#define BNP_QUANTUM_RESET 36864u
#define BNP_CYCLES_LO 0x010u
#define BNP_CYCLES_HI 0x014u
#define BNP_TENANT_ENABLE 0x018u
#define BNP_DRAIN 0x01Cu
#define BNP_ABORT 0x020u
#define BNP_RESET 0x024u
#define BNP_DRAINED 0x028u
#define BNP_HALTED 0x02Cu
#define BNP_IN_RESET 0x030u
#define BNP_ENGINES 0x034u
#define BNP_ENGINES_MASK 0xFFu
#define BNP_ENGINES_VALUE 2u
#define BNP_WEIGHT(t) (0x040u + 4u * (uint32_t)(t))
#define BNP_WEIGHT_WEIGHT_MASK 0xFFu
#define BNP_WEIGHT_RWEIGHT_SHIFT 16u
#define BNP_WEIGHT_RWEIGHT_MASK (0xFFFFu << 16)
#define BNP_BUCKET_RATE(t) (0x080u + 8u * (uint32_t)(t))
#define BNP_BUCKET_RATE_MASK 0xFFFFu
#define BNP_BUCKET_LIMIT_EN (1u << 31)
#define BNP_BUCKET_DEPTH(t) (0x084u + 8u * (uint32_t)(t))
#define BNP_WIN(t, w) (0x100u + 64u * (uint32_t)(t) + 16u * (uint32_t)(w))
#define BNP_WIN_BASE_LO(t, w) (BNP_WIN(t, w) + 0x0u)
#define BNP_WIN_BASE_HI(t, w) (BNP_WIN(t, w) + 0x4u)
#define BNP_WIN_LIMIT_LO(t, w) (BNP_WIN(t, w) + 0x8u)
#define BNP_WIN_LIMIT_HI(t, w) (BNP_WIN(t, w) + 0xCu)
#define BNP_WIN_LIMIT_LO_RESET 0x3Fu
#define BNP_WIN_READ_EN (1u << 16)
#define BNP_WIN_WRITE_EN (1u << 17)

/* Window and ring base words, address bits 31:6 in the low word and 39:32 in the high */
#define BNP_ADDR_LO_MASK 0xFFFFFFC0u
#define BNP_ADDR_HI_MASK 0xFFu

/* Tenant page, offsets from BNP_TENANT_PAGE(t) */
#define BNP_DRING_BASE_LO 0x000u
#define BNP_DRING_BASE_HI 0x004u
#define BNP_DRING_SIZE 0x008u
#define BNP_DRING_HEAD 0x00Cu
#define BNP_DRING_TAIL 0x010u
#define BNP_CRING_BASE_LO 0x020u
#define BNP_CRING_BASE_HI 0x024u
#define BNP_CRING_SIZE 0x028u
#define BNP_CRING_PROD 0x02Cu
#define BNP_CRING_CONS 0x030u
#define BNP_RING_INDEX_MASK 0xFFFFu
#define BNP_INT_STATUS 0x040u
#define BNP_INT_ENABLE 0x044u
#define BNP_INT_CPL (1u << 0)
#define BNP_INT_ERR (1u << 1)
#define BNP_ERR_STATUS 0x048u
#define BNP_ERR_DB_RANGE (1u << 0)
#define BNP_ERR_DB_OVERRUN (1u << 1)
#define BNP_ERR_CONS_RANGE (1u << 2)
#define BNP_ERR_JOB_ERROR (1u << 3)
#define BNP_ERR_CPL_WRITE (1u << 4)
#define BNP_ARRAY_CYCLES_LO 0x050u
#define BNP_ARRAY_CYCLES_HI 0x054u
#define BNP_READ_BYTES_LO 0x058u
#define BNP_READ_BYTES_HI 0x05Cu
#define BNP_WRITE_BYTES_LO 0x060u
#define BNP_WRITE_BYTES_HI 0x064u
#define BNP_JOBS_LO 0x068u
#define BNP_JOBS_HI 0x06Cu
#define BNP_ERRORS_LO 0x070u
#define BNP_ERRORS_HI 0x074u
#define BNP_DENIALS_LO 0x078u
#define BNP_DENIALS_HI 0x07Cu

/* Record sizes in bytes */
#define BNP_JOB_DESC_BYTES 64u
#define BNP_MODEL_HDR_BYTES 64u
#define BNP_LAYER_DESC_BYTES 128u
#define BNP_CPL_BYTES 16u
#define BNP_COL_BYTES 64u
#define BNP_CELL_BYTES 128u
#define BNP_MODEL_MAGIC 0x4D504E42u

/* Layer descriptor type_fmt byte and requantization shift */
#define BNP_LAYER_TYPE_MASK 0x03u
#define BNP_LAYER_GATE_FMT_SHIFT 4u
#define BNP_LAYER_PROJ_FMT_SHIFT 5u
#define BNP_LAYER_FC_ACT_SHIFT 6u
#define BNP_LAYER_FC_ACT_MASK (0x3u << 6)
#define BNP_RQ_SHIFT_MASK 0x3Fu

enum bnp_layer_type { BNP_LSTM = 0, BNP_PLSTM = 1, BNP_GRU = 2, BNP_FC = 3 };
enum bnp_wfmt { BNP_INT8 = 0, BNP_INT4 = 1 };
enum bnp_fc_act { BNP_ACT_NONE = 0, BNP_ACT_RELU = 1, BNP_ACT_SIGMOID = 2, BNP_ACT_TANH = 3 };

enum bnp_status {
  BNP_ST_OK = 0,
  BNP_ST_DESC = 1,
  BNP_ST_WINDOW = 2,
  BNP_ST_BUS = 3,
  BNP_ST_FORMAT = 4,
  BNP_ST_ABORTED = 5
};

enum bnp_field {
  BNP_FLD_NONE = 0x00,
  BNP_FLD_FRAMES = 0x01,
  BNP_FLD_ACTIVE = 0x02,
  BNP_FLD_MODEL_PTR = 0x03,
  BNP_FLD_INPUT_PTR = 0x04,
  BNP_FLD_OUTPUT_PTR = 0x05,
  BNP_FLD_STATE_PTR = 0x06,
  BNP_FLD_SCRATCH_PTR = 0x07,
  BNP_FLD_RESET_MASK = 0x08,
  BNP_FLD_MAGIC = 0x10,
  BNP_FLD_LAYERS = 0x11,
  BNP_FLD_TYPE = 0x20,
  BNP_FLD_IN_WIDTH = 0x21,
  BNP_FLD_CELLS = 0x22,
  BNP_FLD_PROJ = 0x23,
  BNP_FLD_KX = 0x24,
  BNP_FLD_KH = 0x25,
  BNP_FLD_KP = 0x26,
  BNP_FLD_CHAIN = 0x27,
  BNP_FLD_GATE_WPTR = 0x28,
  BNP_FLD_GATE_BPTR = 0x29,
  BNP_FLD_PROJ_WPTR = 0x2A,
  BNP_FLD_PROJ_BPTR = 0x2B,
  BNP_FLD_SHIFT = 0x2C
};

struct bnp_job_desc {
  uint32_t job_id;
  uint16_t stream_group;
  uint8_t frames;
  uint8_t reserved;
  uint64_t active_mask;
  uint64_t reset_mask;
  uint64_t model_ptr;
  uint64_t input_ptr;
  uint64_t output_ptr;
  uint64_t state_ptr;
  uint64_t scratch_ptr;
};

struct bnp_model_hdr {
  uint32_t magic;
  uint32_t version;
  uint8_t layers;
  uint8_t reserved[55];
};

struct bnp_requant {
  uint16_t mult;
  uint16_t shift; /* bits 5:0 */
};

struct bnp_layer_desc {
  uint8_t type_fmt; /* 1:0 type, 4 gate_fmt, 5 proj_fmt, 7:6 fc_act */
  uint8_t reserved0;
  uint16_t in_width;
  uint16_t cells;
  uint16_t proj;
  uint16_t k_x;
  uint16_t k_h;
  uint16_t k_p;
  uint16_t reserved1;
  uint64_t gate_wptr;
  uint64_t gate_bptr;
  uint64_t proj_wptr;
  uint64_t proj_bptr;
  struct bnp_requant gate_rq[8]; /* index 2 * gate + part */
  struct bnp_requant proj_rq;
  struct bnp_requant out_rq;
  uint8_t reserved2[40];
};

struct bnp_cpl_rec {
  uint32_t job_id;
  uint8_t status;
  uint8_t field;
  uint8_t layer;
  uint8_t frame;
  uint64_t reserved;
};

#endif

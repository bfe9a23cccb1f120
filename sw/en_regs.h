#ifndef EN_REGS_H
#define EN_REGS_H

#include <stdint.h>

/* global page */
#define EN_VERSION        0x0000u
#define EN_VERSION_MAJOR(v) ((v) >> 16)
#define EN_VERSION_MINOR(v) ((v) & 0xFFFFu)
#define EN_CTRL           0x0004u
#define EN_CTRL_ENABLE    (1u << 0)
#define EN_STATUS         0x0008u
#define EN_STATUS_MSI_ERR (1u << 0)
#define EN_STATUS_IDLE    (1u << 1)
#define EN_JOBS           0x000Cu
#define EN_CLK_LO         0x0010u
#define EN_CLK_HI         0x0014u
#define EN_CLK_INC        0x0018u
#define EN_ARC_BUSY       0x001Cu
#define EN_ARC_HFC_FILL   (1u << 0)
#define EN_ARC_HFC_BUILD  (1u << 1)
#define EN_ARC_HFC_ENCODE (1u << 2)
#define EN_ARC_HFC_DRAIN  (1u << 3)
#define EN_ARC_HFD_FILL   (1u << 4)
#define EN_ARC_HFD_DECODE (1u << 5)
#define EN_ARC_HFD_OUTPUT (1u << 6)

/* queue pages */
#define EN_Q(q)           (0x1000u + 0x40u * (q))
#define EN_Q_SQ_LO        0x00u
#define EN_Q_SQ_HI        0x04u
#define EN_Q_CQ_LO        0x08u
#define EN_Q_CQ_HI        0x0Cu
#define EN_Q_SIZE         0x10u
#define EN_Q_CTRL         0x14u
#define EN_Q_CTRL_ENABLE  (1u << 0)
#define EN_Q_CTRL_DRAIN   (1u << 1)
#define EN_Q_CTRL_WEIGHT(w) (((uint32_t)(w) & 0xFFu) << 8)
#define EN_Q_SQ_TAIL      0x18u
#define EN_Q_SQ_HEAD      0x1Cu
#define EN_Q_CQ_HEAD      0x20u
#define EN_Q_CQ_TAIL      0x24u
#define EN_Q_MSI_LO       0x28u
#define EN_Q_MSI_HI       0x2Cu
#define EN_Q_MSI_DATA     0x30u
#define EN_Q_COAL         0x34u
#define EN_Q_COAL_VAL(count, time) (((uint32_t)(count) & 0xFFu) | ((uint32_t)(time) << 8))
#define EN_Q_STATUS       0x38u
#define EN_Q_ST_RING_ERR  (1u << 0)
#define EN_Q_ST_IDLE      (1u << 1)
#define EN_Q_ST_DRAINED   (1u << 2)

/* policy pages */
#define EN_P(p)           (0x2000u + 0x40u * (p))
#define EN_P_THR_LO(i)    (0x00u + 8u * (i))
#define EN_P_THR_HI(i)    (0x04u + 8u * (i))
#define EN_P_TIER(i)      (0x20u + 4u * (i))
#define EN_P_TIER_VAL(pool, profile, unit) \
  (((uint32_t)(pool) & 0xFu) | (((uint32_t)(profile) & 0x7u) << 4) | (((uint32_t)(unit) & 0x3u) << 8))
#define EN_P_TIER_FORMAT  (1u << 12)
#define EN_P_SMALL        0x30u
#define EN_P_REPL         0x34u
#define EN_P_CTRL         0x38u
#define EN_P_CTRL_VALID   (1u << 0)

/* pool pages */
#define EN_F(f)           (0x3000u + 0x40u * (f))
#define EN_F_RING_LO      0x00u
#define EN_F_RING_HI      0x04u
#define EN_F_SIZE         0x08u
#define EN_F_PROD         0x0Cu
#define EN_F_CONS         0x10u
#define EN_F_BUFSIZE      0x14u
#define EN_F_STATUS       0x18u
#define EN_F_ST_FAILED    (1u << 0)
#define EN_F_CTRL         0x1Cu
#define EN_F_CTRL_ENABLE  (1u << 0)
#define EN_F_CTRL_CLEAR   (1u << 1)

/* coefficient profile pages */
#define EN_C(c)           (0x4000u + 0x100u * (c))
#define EN_C_CFG          0x00u
#define EN_C_CFG_VAL(k, m) (((uint32_t)(k) & 0x1Fu) | (((uint32_t)(m) & 0x7u) << 8))
#define EN_C_CFG_LRC(k, m, l) (EN_C_CFG_VAL(k, m) | (((uint32_t)(l) & 0x7u) << 16))
#define EN_C_CFG_K(v)     ((uint32_t)(v) & 0x1Fu)
#define EN_C_CFG_M(v)     (((uint32_t)(v) >> 8) & 0x7u)
#define EN_C_CFG_L(v)     (((uint32_t)(v) >> 16) & 0x7u)
#define EN_C_COEF(r, j)   (0x40u + 16u * (r) + 4u * ((j) / 4u))

/* unit codes */
#define EN_UNIT_4K        0u
#define EN_UNIT_8K        1u
#define EN_UNIT_16K       2u

/* opcodes and status */
enum en_opcode { EN_OP_PUT = 1, EN_OP_GET = 2, EN_OP_MIGRATE = 3, EN_OP_SCRUB = 4 };
enum en_status {
  EN_ST_OK = 0, EN_ST_INVALID = 1, EN_ST_TOO_LARGE = 2, EN_ST_NO_BUFFER = 3,
  EN_ST_POOL_ERROR = 4, EN_ST_DMA_ERROR = 5, EN_ST_UNRECOVERABLE = 6, EN_ST_DATA_CORRUPT = 7,
  EN_ST_UNCHANGED = 8, EN_ST_SINGULAR = 9
};

/* memory layouts */
struct en_sqe {
  uint8_t  opcode;
  uint8_t  policy;
  uint16_t cmd_id;
  uint32_t erase;
  uint64_t len;
  uint64_t ctime;
  uint64_t sgl;
  uint32_t sglcnt;
  uint32_t reserved0;
  uint64_t record;
  uint64_t aux;
  uint32_t auxlen;
  uint32_t reserved1;
};

struct en_cqe {
  uint16_t cmd_id;
  uint8_t  status;
  uint8_t  phase;
  uint16_t sq_index;
  uint8_t  queue;
  uint8_t  reserved0;
  uint8_t  tier;
  uint8_t  profile;
  uint8_t  unit;
  uint8_t  pool;
  uint32_t clen;
  uint64_t result;
  uint32_t len;
  uint32_t reserved1;
};

struct en_sgl_entry {
  uint64_t addr;
  uint32_t len;
  uint32_t reserved;
};

struct en_record {
  uint8_t  version;
  uint8_t  profile;
  uint8_t  k;
  uint8_t  m;
  uint8_t  tier;
  uint8_t  pool;
  uint8_t  unit;
  uint8_t  policy;
  uint64_t len;
  uint64_t clen;
  uint64_t ctime;
  uint8_t  format;
  uint8_t  l;
  uint8_t  reserved0[30];
  uint64_t handle[20];
  uint32_t crc[20];
  uint8_t  reserved1[16];
};

struct en_scrub_entry {
  uint32_t stripe;
  uint32_t parity_mask;
  uint64_t reserved;
};

enum en_format { EN_FMT_LZ4 = 0, EN_FMT_ARCHIVE = 1 };

/* GET result fields */
#define EN_RESULT_ERASED(r)    ((uint32_t)(r) & 0xFFFFFu)
#define EN_RESULT_SURVIVORS(r) ((uint32_t)((uint64_t)(r) >> 32) & 0xFFFFFu)

#define EN_BHDR_SLEN(h)   ((uint32_t)(h) & 0x1FFFFu)
#define EN_BHDR_ARC(h)    (((uint32_t)(h) >> 30) & 1u)
#define EN_BHDR_RAW(h)    (((uint32_t)(h) >> 31) & 1u)
#define EN_BHDR_CRC(h)    ((uint32_t)((h) >> 32))

/* archive block descriptor, byte offsets */
#define EN_ARC_DESC_BYTES 296u
#define EN_ARC_MARGIN     512u
#define EN_ARC_D_FORM     0u
#define EN_ARC_D_SRCLEN   1u
#define EN_ARC_D_CRC      4u
#define EN_ARC_D_LIT      8u
#define EN_ARC_D_SEQ      11u
#define EN_ARC_D_SLEN     16u
#define EN_ARC_D_LITCODE  40u
#define EN_ARC_D_SEQCODE  168u

/* rejection kinds of an archive block. the call completes DATA_CORRUPT and the kind is not
   reported, so the codes serve software that checks archive blocks itself */
enum en_arc_reject {
  EN_ARC_REJ_RESERVED = 1, EN_ARC_REJ_SOURCE = 2, EN_ARC_REJ_LENGTHS = 3, EN_ARC_REJ_OVERSUB = 4,
  EN_ARC_REJ_INCOMPLETE = 5, EN_ARC_REJ_STORED = 6, EN_ARC_REJ_SHORT = 7, EN_ARC_REJ_LEFTOVER = 8,
  EN_ARC_REJ_PARSE = 9, EN_ARC_REJ_CRC = 10
};

#endif

/* Omegna-LPM register map, byte offsets on the AXI4-Lite port. */
#ifndef OM_LPM_REGS_H
#define OM_LPM_REGS_H

#include <stdint.h>

#define OM_REG_ID               0x000u
#define OM_REG_VERSION          0x004u
#define OM_REG_GEOMETRY         0x008u
#define OM_REG_CTRL             0x00Cu
#define OM_REG_STATUS           0x010u
#define OM_REG_SHAPE            0x014u
#define OM_REG_BUBBLE           0x018u
#define OM_REG_SCRUB            0x01Cu
#define OM_REG_CMD_BASE_LO      0x020u
#define OM_REG_CMD_BASE_HI      0x024u
#define OM_REG_CMD_SIZE         0x028u
#define OM_REG_CMD_PROD         0x02Cu
#define OM_REG_CMD_CONS         0x030u
#define OM_REG_HALT_INFO        0x034u
#define OM_REG_CPL_BASE_LO      0x040u
#define OM_REG_CPL_BASE_HI      0x044u
#define OM_REG_CPL_SIZE         0x048u
#define OM_REG_CPL_PROD         0x04Cu
#define OM_REG_CPL_CONS         0x050u
#define OM_REG_INT_STATUS       0x060u
#define OM_REG_INT_ENABLE       0x064u
#define OM_REG_INT_COALESCE     0x068u
#define OM_REG_URPF_DISCARD_LO  0x070u
#define OM_REG_URPF_DISCARD_HI  0x074u
#define OM_REG_ECMP_WINDOW      0x078u
#define OM_REG_ECMP_SEED        0x07Cu
#define OM_REG_ECMP_GEOMETRY    0x080u
#define OM_REG_ACL_CTRL         0x084u
#define OM_REG_ACL_GEOMETRY     0x088u
#define OM_REG_COUNTER_LO(i)    (0x100u + 8u * (uint32_t)(i))
#define OM_REG_COUNTER_HI(i)    (0x104u + 8u * (uint32_t)(i))
#define OM_REG_ERRLOG_STATUS    0x200u
#define OM_REG_ERRLOG_DATA0     0x204u
#define OM_REG_ERRLOG_DATA1     0x208u
#define OM_REG_ERRLOG_POP       0x20Cu
#define OM_REG_UELOG_PENDING    0x220u
#define OM_REG_UELOG_ADDR(r)    (0x240u + 4u * (uint32_t)(r))

#define OM_ID_VALUE             0x4F4C504Du
#define OM_VERSION_VALUE        0x00010003u

/* CTRL */
#define OM_CTRL_LOOKUP_EN       (1u << 0)
#define OM_CTRL_RING_EN         (1u << 1)
#define OM_CTRL_RING_RESET      (1u << 2)
#define OM_CTRL_RING_RESTART    (1u << 3)

/* STATUS */
#define OM_STATUS_INIT_DONE       (1u << 0)
#define OM_STATUS_RING_HALTED     (1u << 1)
#define OM_STATUS_RING_RESET_DONE (1u << 2)
#define OM_STATUS_RING_IDLE       (1u << 3)
#define OM_STATUS_PIPE_EMPTY      (1u << 4)

/* SHAPE */
#define OM_SHAPE_W_IPV4(v)      ((uint32_t)(v) & 0x1Fu)
#define OM_SHAPE_W_IPV6(v)      (((uint32_t)(v) & 0x1Fu) << 8)

/* INT_STATUS and INT_ENABLE */
#define OM_INT_COMPLETION       (1u << 0)
#define OM_INT_RING_HALT        (1u << 1)
#define OM_INT_CPL_WRITE_ERROR  (1u << 2)
#define OM_INT_ECC_CORRECTED    (1u << 3)
#define OM_INT_ECC_UNCORRECTABLE (1u << 4)
#define OM_INT_LOG_OVERFLOW     (1u << 5)
#define OM_INT_SHAPE_REFUSED    (1u << 6)
#define OM_INT_RING_RESET_DONE  (1u << 7)

/* INT_COALESCE */
#define OM_COALESCE(count, timer) (((uint32_t)(count) & 0xFFu) | (((uint32_t)(timer) & 0xFFFFu) << 16))

/* URPF_DISCARD_LO and URPF_DISCARD_HI: source result indexes LO to HI fail the check */
#define OM_DISCARD_MASK         0xFFFFFu
#define OM_DISCARD_LO_RESET     0xFFFFFu
#define OM_DISCARD_HI_RESET     0x00000u

/* ECMP_WINDOW: result indexes BASE * 4096 to BASE * 4096 + 4095 name ECMP groups */
#define OM_ECMP_WINDOW_ENABLE   (1u << 0)
#define OM_ECMP_WINDOW_BASE(v)  (((uint32_t)(v) & 0xFFu) << 12)
#define OM_ECMP_GROUP_SPAN      4096u

/* ECMP_SEED */
#define OM_ECMP_SEED_MASK       0xFFFFu

/* ECMP_GEOMETRY */
#define OM_ECMP_GEOMETRY_GROUP_BITS(r) ((uint32_t)(r) & 0xFu)
#define OM_ECMP_GEOMETRY_SLOT_BITS(r)  (((uint32_t)(r) >> 4) & 0xFu)

/* ACL_CTRL */
#define OM_ACL_CTRL_ENABLE      (1u << 0)

/* ACL_GEOMETRY */
#define OM_ACL_GEOMETRY_LEVELS(r)    ((uint32_t)(r) & 0xFu)
#define OM_ACL_GEOMETRY_WORD_BITS(r) (((uint32_t)(r) >> 4) & 0xFu)
#define OM_ACL_GEOMETRY_BANKS(r)     (((uint32_t)(r) >> 8) & 0xFFu)
#define OM_ACL_GEOMETRY_ROW_BITS(r)  (((uint32_t)(r) >> 16) & 0xFu)

/* ERRLOG_DATA0 and ERRLOG_DATA1 of the head entry */
#define OM_ERRLOG_ADDR(d0)      ((uint32_t)(d0) & 0xFFFFFu)
#define OM_ERRLOG_SYNDROME(d0)  (((uint32_t)(d0) >> 20) & 0xFFu)
#define OM_ERRLOG_CODEWORD(d0)  (((uint32_t)(d0) >> 28) & 0x7u)
#define OM_ERRLOG_KIND(d1)      (((uint32_t)(d1) >> 4) & 0x3u)
#define OM_ERRLOG_SCRUB         (1u << 6)
#define OM_ERRLOG_RAM(d1)       (((uint32_t)(d1) >> 8) & 0x1Fu)
#define OM_ERRLOG_VALID         (1u << 31)

/* counters */
enum om_counter {
  OM_CNT_LOOKUPS = 0,
  OM_CNT_HITS = 1,
  OM_CNT_MISSES = 2,
  OM_CNT_POISONED = 3,
  OM_CNT_SPT_ANSWERS = 4,
  OM_CNT_STALL_CREDIT = 5,
  OM_CNT_STALL_BUBBLE = 6,
  OM_CNT_STALL_DISABLED = 7,
  OM_CNT_COMMANDS = 8,
  OM_CNT_NODE_WORDS = 9,
  OM_CNT_CORRECTED = 10,
  OM_CNT_UNCORRECTABLE = 11,
  OM_CNT_SCRUB_PASSES = 12,
  OM_CNT_URPF_CHECKED = 13,
  OM_CNT_URPF_FAILS = 14,
  OM_CNT_URPF_UNKNOWN = 15,
  OM_CNT_STALL_SECOND_SLOT = 16,
  OM_CNT_ECMP_RESOLVED = 17,
  OM_CNT_ECMP_EMPTY = 18,
  OM_CNT_ACL_CLASSIFIED = 19,
  OM_CNT_ACL_MATCHES = 20,
  OM_CNT_ACL_NO_MATCH = 21,
  OM_CNT_ACL_POISONED = 22
};

#define OM_COUNTERS             23u

/* key beat, bit positions in s_key_tdata */
#define OM_KEY_TDATA_BITS       352u
#define OM_KEY_ADDR_LSB         0u
#define OM_KEY_ADDR_MSB         127u
#define OM_KEY_TAG_LSB          128u
#define OM_KEY_TAG_MSB          143u
#define OM_KEY_VRF_LSB          144u
#define OM_KEY_VRF_MSB          155u
#define OM_KEY_FAMILY_BIT       156u
#define OM_KEY_URPF_BIT         157u
#define OM_KEY_ALLOW_DEFAULT_BIT 158u
#define OM_KEY_SOURCE_LSB       160u
#define OM_KEY_SOURCE_MSB       287u
#define OM_KEY_HASH_LSB         288u
#define OM_KEY_HASH_MSB         303u
#define OM_KEY_PROTO_LSB        304u
#define OM_KEY_PROTO_MSB        311u
#define OM_KEY_SPORT_LSB        312u
#define OM_KEY_SPORT_MSB        327u
#define OM_KEY_DPORT_LSB        328u
#define OM_KEY_DPORT_MSB        343u
#define OM_KEY_ACL_LSB          344u
#define OM_KEY_ACL_MSB          349u
#define OM_KEY_CLASSIFY_BIT     350u

/* result beat, bit positions in m_res_tdata */
#define OM_RES_TDATA_BITS       112u
#define OM_RES_RESULT_LSB       0u
#define OM_RES_RESULT_MSB       19u
#define OM_RES_LEN_LSB          20u
#define OM_RES_LEN_MSB          27u
#define OM_RES_STATUS_LSB       28u
#define OM_RES_STATUS_MSB       29u
#define OM_RES_RESOLVED_BIT     30u
#define OM_RES_TAG_LSB          32u
#define OM_RES_TAG_MSB          47u
#define OM_RES_SRC_RESULT_LSB   48u
#define OM_RES_SRC_RESULT_MSB   67u
#define OM_RES_SRC_LEN_LSB      68u
#define OM_RES_SRC_LEN_MSB      75u
#define OM_RES_SRC_STATUS_LSB   76u
#define OM_RES_SRC_STATUS_MSB   77u
#define OM_RES_VERDICT_LSB      78u
#define OM_RES_VERDICT_MSB      79u
#define OM_RES_GROUP_LSB        80u
#define OM_RES_GROUP_MSB        91u
#define OM_RES_ACL_STATUS_LSB   92u
#define OM_RES_ACL_STATUS_MSB   93u
#define OM_RES_RULE_LSB         96u
#define OM_RES_RULE_MSB         111u

/* result status, destination and source; a source answer is never an empty group */
enum om_res_status {
  OM_RES_MISS = 0,
  OM_RES_HIT = 1,
  OM_RES_POISON = 2,
  OM_RES_EMPTY_GROUP = 3
};

/* uRPF verdict */
enum om_verdict {
  OM_VERDICT_NONE = 0,
  OM_VERDICT_PASS = 1,
  OM_VERDICT_FAIL = 2,
  OM_VERDICT_UNKNOWN = 3
};

/* ACL status of a result */
enum om_acl_status {
  OM_ACL_NOT_CLASSIFIED = 0,
  OM_ACL_MATCH = 1,
  OM_ACL_NO_MATCH = 2,
  OM_ACL_POISON = 3
};

/* RAM identifiers in the error logs; ACL level l is OM_RAM_ACL_LEVEL0 + l */
enum om_ram {
  OM_RAM_LEVEL0 = 0,
  OM_RAM_RECORD = 8,
  OM_RAM_DISP = 9,
  OM_RAM_VDEF = 10,
  OM_RAM_GROUP = 11,
  OM_RAM_MEMBER = 12,
  OM_RAM_ACL_ROOT = 13,
  OM_RAM_ACL_LEVEL0 = 14,
  OM_RAM_ACL_RULE = 22
};

#define OM_RAMS                 23u

/* bits 3:0 of ERRLOG_DATA1 hold the RAM below 15 and this value for an ACL RAM */
#define OM_ERRLOG_RAM_OLD(d1)   ((uint32_t)(d1) & 0xFu)
#define OM_ERRLOG_RAM_OLD_ACL   15u

/* command opcodes and completion codes */
#define OM_OP_NODE              0x01u
#define OM_OP_RECORD            0x02u
#define OM_OP_ENTRY             0x03u
#define OM_OP_REASSIGN          0x04u
#define OM_OP_FLIP              0x05u
#define OM_OP_FENCE             0x06u
#define OM_OP_GROUP             0x07u
#define OM_OP_MEMBER            0x08u
#define OM_OP_ACL_ROOT          0x09u
#define OM_OP_ACL_WORDS         0x0Au
#define OM_OP_RULES             0x0Bu

enum om_code {
  OM_ERR_NONE = 0,
  OM_ERR_OPCODE = 1,
  OM_ERR_RESERVED = 2,
  OM_ERR_LEVEL = 3,
  OM_ERR_TILE = 4,
  OM_ERR_WORD = 5,
  OM_ERR_COUNT = 6,
  OM_ERR_SLOT = 7,
  OM_ERR_ENTRY = 8,
  OM_ERR_ENGINE = 9,
  OM_ERR_BUCKET = 10,
  OM_ERR_SLVERR = 11,
  OM_ERR_DECERR = 12,
  OM_ERR_GROUP = 13,
  OM_ERR_MEMBER = 14,
  OM_ERR_ROW = 15,
  OM_ERR_RULE = 16
};

/* completion record, 32 bytes, little-endian */
struct om_completion {
  uint64_t cookie;
  uint32_t ring_index;
  uint8_t code;
  uint8_t opcode;
  uint16_t zero0;
  uint8_t phase; /* bit 0 */
  uint8_t zero1[15];
};

#endif

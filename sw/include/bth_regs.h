/* Bethel-RS registers and memory records */

#ifndef BTH_REGS_H
#define BTH_REGS_H

#include <stddef.h>
#include <stdint.h>

#if defined(__cplusplus)
#define BTH_STATIC_ASSERT(cond, name) static_assert(cond, #name)
#elif defined(__STDC_VERSION__) && (__STDC_VERSION__ >= 201112L)
#define BTH_STATIC_ASSERT(cond, name) _Static_assert(cond, #name)
#else
#define BTH_STATIC_ASSERT(cond, name) typedef char bth_static_assert_##name[(cond) ? 1 : -1]
#endif

/* Field access on a register or record word */
#define BTH_FIELD_GET(word, field) (((word) & field##_MASK) >> field##_SHIFT)
#define BTH_FIELD_PREP(field, value) ((((uint64_t)(value)) << field##_SHIFT) & field##_MASK)

/* Resources */
#define BTH_NUM_QUEUES 4u
#define BTH_NUM_PROFILES 8u
#define BTH_NUM_CTX 16u

/* Code and ring limits */
#define BTH_N_MIN 16u
#define BTH_N_MAX 256u
#define BTH_CHECK_MIN 2u
#define BTH_CHECK_MAX 32u
#define BTH_RING_LOG2_MIN 2u
#define BTH_RING_LOG2_MAX 12u
#define BTH_ACCEPT_ALWAYS 0x1FFFu

/* Global registers */
#define BTH_REG_ID 0x000u
#define BTH_REG_VERSION 0x004u
#define BTH_REG_IRQ_STATUS 0x008u
#define BTH_REG_IRQ_ENABLE 0x00Cu
#define BTH_REG_CTX_TIMEOUT 0x010u
#define BTH_REG_CTX_RELEASE 0x014u
#define BTH_REG_CTX_STATE 0x018u
#define BTH_REG_CTX_OWNER 0x01Cu
#define BTH_REG_ERR_ADDR 0x020u
#define BTH_REG_ERR_INFO 0x024u
#define BTH_REG_QCH_STATUS 0x028u
#define BTH_REG_CONFIG 0x02Cu

/* Queue registers */
#define BTH_QUEUE_BLOCK_BASE 0x100u
#define BTH_QUEUE_BLOCK_STRIDE 0x020u
#define BTH_QUEUE_REG(q, offset) (BTH_QUEUE_BLOCK_BASE + BTH_QUEUE_BLOCK_STRIDE * (uint32_t)(q) + (offset))
#define BTH_REG_QCTRL(q) BTH_QUEUE_REG(q, 0x000u)
#define BTH_REG_QSTATUS(q) BTH_QUEUE_REG(q, 0x004u)
#define BTH_REG_DESC_BASE(q) BTH_QUEUE_REG(q, 0x008u)
#define BTH_REG_STAT_BASE(q) BTH_QUEUE_REG(q, 0x00Cu)
#define BTH_REG_PROD(q) BTH_QUEUE_REG(q, 0x010u)
#define BTH_REG_CONS(q) BTH_QUEUE_REG(q, 0x014u)

/* Profile registers */
#define BTH_PROFILE_BLOCK_BASE 0x200u
#define BTH_PROFILE_BLOCK_STRIDE 0x010u
#define BTH_PROFILE_REG(p, offset) \
  (BTH_PROFILE_BLOCK_BASE + BTH_PROFILE_BLOCK_STRIDE * (uint32_t)(p) + (offset))
#define BTH_REG_PCODE(p) BTH_PROFILE_REG(p, 0x000u)
#define BTH_REG_PPUNCT(p) BTH_PROFILE_REG(p, 0x004u)
#define BTH_REG_PPOLICY(p) BTH_PROFILE_REG(p, 0x008u)
#define BTH_REG_PSTATUS(p) BTH_PROFILE_REG(p, 0x00Cu)

/* ID and VERSION values */
#define BTH_ID_VALUE 0x42544831u
#define BTH_VERSION_VALUE 0x00010000u

/* IRQ_STATUS and IRQ_ENABLE */
#define BTH_IRQ_DONE_SHIFT 0
#define BTH_IRQ_DONE_MASK 0x0000000Fu
#define BTH_IRQ_QERR_SHIFT 4
#define BTH_IRQ_QERR_MASK 0x000000F0u
#define BTH_IRQ_ABORT_DONE_SHIFT 8
#define BTH_IRQ_ABORT_DONE_MASK 0x00000F00u
#define BTH_IRQ_CTX_EXPIRED_SHIFT 12
#define BTH_IRQ_CTX_EXPIRED_MASK 0x00001000u
#define BTH_IRQ_DONE(q) (1u << (BTH_IRQ_DONE_SHIFT + (q)))
#define BTH_IRQ_QERR(q) (1u << (BTH_IRQ_QERR_SHIFT + (q)))
#define BTH_IRQ_ABORT_DONE(q) (1u << (BTH_IRQ_ABORT_DONE_SHIFT + (q)))

/* CTX_RELEASE, CTX_STATE and CTX_OWNER */
#define BTH_CTX_RELEASE_CTX_SHIFT 0
#define BTH_CTX_RELEASE_CTX_MASK 0x0000000Fu
#define BTH_CTX_STATE_SHIFT(c) (2u * (c))
#define BTH_CTX_STATE_MASK(c) (0x3u << BTH_CTX_STATE_SHIFT(c))
#define BTH_CTX_OWNER_SHIFT(c) (2u * (c))
#define BTH_CTX_OWNER_MASK(c) (0x3u << BTH_CTX_OWNER_SHIFT(c))

/* ERR_INFO */
#define BTH_ERR_INFO_QUEUE_SHIFT 0
#define BTH_ERR_INFO_QUEUE_MASK 0x00000003u
#define BTH_ERR_INFO_VALID_SHIFT 31
#define BTH_ERR_INFO_VALID_MASK 0x80000000u

/* QCH_STATUS */
#define BTH_QCH_STATUS_STOPPED_SHIFT 0
#define BTH_QCH_STATUS_STOPPED_MASK 0x00000001u
#define BTH_QCH_STATUS_QACTIVE_SHIFT 1
#define BTH_QCH_STATUS_QACTIVE_MASK 0x00000002u

/* CONFIG */
#define BTH_CONFIG_ENGINES_SHIFT 0
#define BTH_CONFIG_ENGINES_MASK 0x0000000Fu

/* QCTRL */
#define BTH_QCTRL_ENABLE_SHIFT 0
#define BTH_QCTRL_ENABLE_MASK 0x00000001u
#define BTH_QCTRL_ABORT_SHIFT 1
#define BTH_QCTRL_ABORT_MASK 0x00000002u
#define BTH_QCTRL_SIZE_LOG2_SHIFT 8
#define BTH_QCTRL_SIZE_LOG2_MASK 0x00000F00u
#define BTH_QCTRL_SIZE_LOG2_RESET 2u

/* QSTATUS */
#define BTH_QSTATUS_STATE_SHIFT 0
#define BTH_QSTATUS_STATE_MASK 0x00000003u
#define BTH_QSTATUS_DRAINED_SHIFT 2
#define BTH_QSTATUS_DRAINED_MASK 0x00000004u
#define BTH_QSTATUS_DRAIN_COUNT_SHIFT 16
#define BTH_QSTATUS_DRAIN_COUNT_MASK 0xFFFF0000u

/* DESC_BASE, STAT_BASE, PROD and CONS */
#define BTH_DESC_BASE_SHIFT 5
#define BTH_DESC_BASE_MASK 0xFFFFFFE0u
#define BTH_STAT_BASE_SHIFT 4
#define BTH_STAT_BASE_MASK 0xFFFFFFF0u
#define BTH_RING_INDEX_SHIFT 0
#define BTH_RING_INDEX_MASK 0x00000FFFu

/* PCODE */
#define BTH_PCODE_N_SHIFT 0
#define BTH_PCODE_N_MASK 0x000001FFu
#define BTH_PCODE_EXT_SHIFT 9
#define BTH_PCODE_EXT_MASK 0x00000200u
#define BTH_PCODE_CHECK_SHIFT 16
#define BTH_PCODE_CHECK_MASK 0x003F0000u
#define BTH_PCODE_FIRST_ROOT_SHIFT 24
#define BTH_PCODE_FIRST_ROOT_MASK 0xFF000000u

/* PPOLICY */
#define BTH_PPOLICY_POLICY_SHIFT 0
#define BTH_PPOLICY_POLICY_MASK 0x00000003u
#define BTH_PPOLICY_ERASE_THRESH_SHIFT 4
#define BTH_PPOLICY_ERASE_THRESH_MASK 0x000000F0u
#define BTH_PPOLICY_ACCEPT_SHIFT 16
#define BTH_PPOLICY_ACCEPT_MASK 0x1FFF0000u

/* PSTATUS */
#define BTH_PSTATUS_VALID_SHIFT 0
#define BTH_PSTATUS_VALID_MASK 0x00000001u
#define BTH_PSTATUS_FAIL_SHIFT 4
#define BTH_PSTATUS_FAIL_MASK 0x000000F0u

/* First failing profile check in PSTATUS.FAIL */
#define BTH_PCHK_OK 0u
#define BTH_PCHK_N 1u
#define BTH_PCHK_EXT 2u
#define BTH_PCHK_CHECK 3u
#define BTH_PCHK_K 4u
#define BTH_PCHK_PUNCT 5u
#define BTH_PCHK_POLICY 6u

/* Soft-path policies */
#define BTH_POLICY_HARD_ONLY 0u
#define BTH_POLICY_SOFT_ON_FAIL 1u
#define BTH_POLICY_SOFT_ALWAYS 2u

/* Queue states in QSTATUS.STATE */
#define BTH_QSTATE_DISABLED 0u
#define BTH_QSTATE_RUNNING 1u
#define BTH_QSTATE_ABORTING 2u
#define BTH_QSTATE_ERROR 3u

/* Context states in CTX_STATE */
#define BTH_CTX_FREE 0u
#define BTH_CTX_BUSY 1u
#define BTH_CTX_PARKED 2u

/* Descriptor opcodes */
#define BTH_OP_ENCODE 1u
#define BTH_OP_RELEASE 2u
#define BTH_OP_DECODE 3u
#define BTH_OP_RESUME 4u

/* Status record results */
#define BTH_RES_OK 0x00u
#define BTH_RES_CORRECTED 0x01u
#define BTH_RES_CORRECTED_SOFT 0x02u
#define BTH_RES_FAILED 0x03u
#define BTH_RES_FAILED_PARKED 0x04u
#define BTH_RES_MALFORMED 0x10u
#define BTH_RES_DESC_READ_ERR 0x11u
#define BTH_RES_DATA_READ_ERR 0x12u
#define BTH_RES_DATA_WRITE_ERR 0x13u
#define BTH_RES_ABORTED 0x14u
#define BTH_RES_CTX_NOT_FREE 0x15u
#define BTH_RES_CTX_EXPIRED 0x16u

/* Malformed descriptor details */
#define BTH_MAL_NONE 0x00u
#define BTH_MAL_OPCODE 0x01u
#define BTH_MAL_RESERVED 0x02u
#define BTH_MAL_PROFILE 0x03u
#define BTH_MAL_ADDRESS 0x04u
#define BTH_MAL_MASK_EMPTY 0x05u
#define BTH_MAL_MASK_NOT_HELD 0x06u
#define BTH_MAL_RESUME_MASK 0x07u

/* Descriptor, four little-endian 64-bit words */
typedef struct bth_desc {
  uint64_t word0;
  uint64_t src;
  uint64_t rel;
  uint64_t dst;
} bth_desc_t;

#define BTH_DESC_BYTES 32u
BTH_STATIC_ASSERT(sizeof(bth_desc_t) == BTH_DESC_BYTES, desc_size);
BTH_STATIC_ASSERT(offsetof(bth_desc_t, src) == 8u, desc_src_offset);
BTH_STATIC_ASSERT(offsetof(bth_desc_t, rel) == 16u, desc_rel_offset);
BTH_STATIC_ASSERT(offsetof(bth_desc_t, dst) == 24u, desc_dst_offset);

/* Descriptor word 0 */
#define BTH_DESC_OP_SHIFT 0
#define BTH_DESC_OP_MASK 0x000000000000000Full
#define BTH_DESC_PROFILE_SHIFT 4
#define BTH_DESC_PROFILE_MASK 0x0000000000000070ull
#define BTH_DESC_PARK_SHIFT 7
#define BTH_DESC_PARK_MASK 0x0000000000000080ull
#define BTH_DESC_CONTEXT_SHIFT 8
#define BTH_DESC_CONTEXT_MASK 0x0000000000000F00ull
#define BTH_DESC_RESERVED_SHIFT 12
#define BTH_DESC_RESERVED_MASK 0x000000000000F000ull
#define BTH_DESC_USER_TAG_SHIFT 16
#define BTH_DESC_USER_TAG_MASK 0x00000000FFFF0000ull
#define BTH_DESC_MASK_SHIFT 32
#define BTH_DESC_MASK_MASK 0xFFFFFFFF00000000ull

/* Status record, two little-endian 64-bit words */
typedef struct bth_status {
  uint64_t word0;
  uint64_t word1;
} bth_status_t;

#define BTH_STATUS_BYTES 16u
BTH_STATIC_ASSERT(sizeof(bth_status_t) == BTH_STATUS_BYTES, status_size);
BTH_STATIC_ASSERT(offsetof(bth_status_t, word1) == 8u, status_word1_offset);

/* Status word 0 */
#define BTH_STATUS_RESULT_SHIFT 0
#define BTH_STATUS_RESULT_MASK 0x00000000000000FFull
#define BTH_STATUS_DETAIL_SHIFT 8
#define BTH_STATUS_DETAIL_MASK 0x000000000000FF00ull
#define BTH_STATUS_USER_TAG_SHIFT 16
#define BTH_STATUS_USER_TAG_MASK 0x00000000FFFF0000ull
#define BTH_STATUS_ERRORS_SHIFT 32
#define BTH_STATUS_ERRORS_MASK 0x000000FF00000000ull
#define BTH_STATUS_ERASURES_SHIFT 40
#define BTH_STATUS_ERASURES_MASK 0x0000FF0000000000ull
#define BTH_STATUS_CONTEXT_SHIFT 48
#define BTH_STATUS_CONTEXT_MASK 0x000F000000000000ull
#define BTH_STATUS_SOFT_SHIFT 52
#define BTH_STATUS_SOFT_MASK 0x0010000000000000ull
#define BTH_STATUS_PARKED_SHIFT 53
#define BTH_STATUS_PARKED_MASK 0x0020000000000000ull

/* Status word 1 */
#define BTH_STATUS_GD_SHIFT 0
#define BTH_STATUS_GD_MASK 0x000000000000FFFFull
#define BTH_STATUS_DESC_INDEX_SHIFT 16
#define BTH_STATUS_DESC_INDEX_MASK 0x00000000FFFF0000ull

#endif /* BTH_REGS_H */

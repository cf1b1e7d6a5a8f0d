#ifndef GAL_REGS_H
#define GAL_REGS_H

#include <stddef.h>
#include <stdint.h>

/* registers, byte offsets on the AXI4-Lite port */
#define GAL_REG_ID          0x000u
#define GAL_REG_BUILD       0x004u
#define GAL_REG_CTRL        0x008u
#define GAL_REG_STATUS      0x00Cu
#define GAL_REG_IRQ_STATUS  0x010u
#define GAL_REG_IRQ_ENABLE  0x014u
#define GAL_REG_COAL_COUNT  0x018u
#define GAL_REG_COAL_TIMER  0x01Cu
#define GAL_REG_CPL_BASE_LO 0x020u
#define GAL_REG_CPL_BASE_HI 0x024u
#define GAL_REG_CPL_SIZE    0x028u
#define GAL_REG_CPL_HEAD    0x02Cu
#define GAL_REG_CPL_TAIL    0x030u
#define GAL_REG_JOBS_DONE   0x034u

#define GAL_RING_COUNT 4u
#define GAL_REG_RING(r, offset) (0x100u + 0x20u * (uint32_t)(r) + (offset))
#define GAL_REG_RING_BASE_LO(r) GAL_REG_RING(r, 0x00u)
#define GAL_REG_RING_BASE_HI(r) GAL_REG_RING(r, 0x04u)
#define GAL_REG_RING_SIZE(r)    GAL_REG_RING(r, 0x08u)
#define GAL_REG_RING_HEAD(r)    GAL_REG_RING(r, 0x0Cu)
#define GAL_REG_RING_TAIL(r)    GAL_REG_RING(r, 0x10u)
#define GAL_REG_RING_CTRL(r)    GAL_REG_RING(r, 0x14u)
#define GAL_REG_RING_STATUS(r)  GAL_REG_RING(r, 0x18u)

/* register values and fields */
#define GAL_ID_VALUE 0x47414C53u

#define GAL_BUILD_DEC_LOG_N_MASK  0x0000000Fu
#define GAL_BUILD_ENC_LOG_N_SHIFT 4u
#define GAL_BUILD_ENC_LOG_N_MASK  0x000000F0u
#define GAL_BUILD_LIST_MAX_SHIFT  8u
#define GAL_BUILD_LIST_MAX_MASK   0x00000F00u
#define GAL_BUILD_RINGS_SHIFT     12u
#define GAL_BUILD_RINGS_MASK      0x0000F000u
#define GAL_BUILD_ENGINES_SHIFT   16u
#define GAL_BUILD_ENGINES_MASK    0x000F0000u
#define GAL_BUILD_UCI_DEC         0x00100000u

#define GAL_CTRL_RUN 0x1u

#define GAL_STATUS_FATAL    0x1u
#define GAL_STATUS_DEC_BUSY 0x2u
#define GAL_STATUS_ENC_BUSY 0x4u
#define GAL_STATUS_IDLE     0x8u

#define GAL_IRQ_CPL   0x1u
#define GAL_IRQ_FATAL 0x2u

#define GAL_COAL_COUNT_MASK  0x0000FFFFu
#define GAL_CPL_BASE_LO_MASK 0xFFFFFFF0u
#define GAL_RING_BASE_LO_MASK 0xFFFFFFC0u
#define GAL_BASE_HI_MASK     0x000000FFu
#define GAL_SIZE_MASK        0x0000000Fu
#define GAL_SIZE_LOG2_MIN    1u
#define GAL_SIZE_LOG2_MAX    12u
#define GAL_INDEX_MASK       0x0000FFFFu

#define GAL_RING_CTRL_ENABLE 0x1u
#define GAL_RING_CTRL_ABORT  0x2u

#define GAL_RING_STATUS_ACTIVE   0x1u
#define GAL_RING_STATUS_ABORTING 0x2u

/* opcodes and statuses */
enum gal_opcode {
    GAL_OP_DECODE = 1,
    GAL_OP_SEARCH = 2,
    GAL_OP_ENCODE = 3,
    GAL_OP_UCI_DECODE = 4
};

enum gal_status {
    GAL_STATUS_OK = 0x00,
    GAL_STATUS_BAD_DESC = 0x01,
    GAL_STATUS_DESC_FETCH = 0x02,
    GAL_STATUS_BUS_ERR = 0x03,
    GAL_STATUS_ABORTED = 0x04
};

/* memory layouts, little-endian */
struct gal_desc {
    uint8_t opcode;
    uint8_t list_log2;
    uint8_t rnti_count;
    uint8_t reserved_3;
    uint32_t tag;
    uint64_t src_addr;
    uint64_t dst_addr;
    uint64_t cand_addr;
    uint16_t e_len;
    uint16_t a_len;
    uint16_t size1;
    uint16_t cce_count;
    uint16_t cand_count;
    uint16_t reserved_42;
    uint32_t threshold;
    uint16_t rnti[4];
    uint8_t reserved_56[8];
};

struct gal_cand_entry {
    uint8_t start_cce;
    uint8_t agg_level;
    uint16_t reserved_2;
};

struct gal_hit {
    uint32_t abs_metric;
    uint16_t rnti;
    uint8_t rnti_index;
    uint8_t a_len;
    uint16_t cand_index;
    uint8_t start_cce;
    uint8_t agg_level;
    uint8_t payload[20];
};

/* record of a UCI_DECODE job, 16 * (1 + ceil(a_len / 128)) bytes of it written */
struct gal_uci_result {
    uint32_t abs_metric[2];
    uint16_t a_len;
    uint8_t seg_count;
    uint8_t reserved_11[5];
    uint8_t payload[224];
};

struct gal_cpl {
    uint32_t tag;
    uint16_t slot;
    uint8_t ring_phase;
    uint8_t status;
    uint16_t hit_count;
    uint16_t reserved_10;
    uint32_t cycles;
};

#define GAL_CPL_RING_MASK  0x03u
#define GAL_CPL_PHASE      0x80u

/*
 * abandonment thresholds in gal_desc.threshold, each with 16 fraction bits. Bits 15:0 serve
 * codes in repetition mode (E >= N), and bits 31:16 punctured and shortened codes (E < N).
 * When bits 31:16 are 0, bits 15:0 serve every code. A threshold of 0 disables the rule.
 */
#define GAL_ABANDON_REPETITION_MASK     0x0000FFFFu
#define GAL_ABANDON_REPETITION_SHIFT    0u
#define GAL_ABANDON_PUNCTURED_MASK      0xFFFF0000u
#define GAL_ABANDON_PUNCTURED_SHIFT     16u
#define GAL_ABANDON_REPETITION_DEFAULT  0x5600u
#define GAL_ABANDON_PUNCTURED_DEFAULT   0x5500u
#define GAL_ABANDON_DEFAULT \
    ((GAL_ABANDON_PUNCTURED_DEFAULT << GAL_ABANDON_PUNCTURED_SHIFT) | \
     (GAL_ABANDON_REPETITION_DEFAULT << GAL_ABANDON_REPETITION_SHIFT))

#define GAL_DESC_BYTES 64u
#define GAL_CAND_BYTES 4u
#define GAL_HIT_BYTES  32u
#define GAL_CPL_BYTES  16u
#define GAL_CCE_BYTES  128u
#define GAL_CCE_LLRS   108u

#define GAL_UCI_HEADER_BYTES     16u
#define GAL_UCI_PAYLOAD_BITS_MAX 1706u
#define GAL_UCI_RESULT_BYTES(a_len) \
    (GAL_UCI_HEADER_BYTES * (1u + ((uint32_t)(a_len) + 127u) / 128u))
#define GAL_UCI_RESULT_BYTES_MAX GAL_UCI_RESULT_BYTES(GAL_UCI_PAYLOAD_BITS_MAX)

_Static_assert(sizeof(struct gal_desc) == GAL_DESC_BYTES, "descriptor size");
_Static_assert(offsetof(struct gal_desc, tag) == 4, "descriptor tag");
_Static_assert(offsetof(struct gal_desc, src_addr) == 8, "descriptor src_addr");
_Static_assert(offsetof(struct gal_desc, dst_addr) == 16, "descriptor dst_addr");
_Static_assert(offsetof(struct gal_desc, cand_addr) == 24, "descriptor cand_addr");
_Static_assert(offsetof(struct gal_desc, e_len) == 32, "descriptor e_len");
_Static_assert(offsetof(struct gal_desc, cand_count) == 40, "descriptor cand_count");
_Static_assert(offsetof(struct gal_desc, threshold) == 44, "descriptor threshold");
_Static_assert(offsetof(struct gal_desc, rnti) == 48, "descriptor rnti");
_Static_assert(offsetof(struct gal_desc, reserved_56) == 56, "descriptor reserved");
_Static_assert(sizeof(struct gal_cand_entry) == GAL_CAND_BYTES, "candidate size");
_Static_assert(sizeof(struct gal_hit) == GAL_HIT_BYTES, "hit record size");
_Static_assert(offsetof(struct gal_hit, cand_index) == 8, "hit cand_index");
_Static_assert(offsetof(struct gal_hit, payload) == 12, "hit payload");
_Static_assert(sizeof(struct gal_uci_result) == GAL_UCI_RESULT_BYTES_MAX, "uci result size");
_Static_assert(offsetof(struct gal_uci_result, a_len) == 8, "uci result a_len");
_Static_assert(offsetof(struct gal_uci_result, seg_count) == 10, "uci result seg_count");
_Static_assert(offsetof(struct gal_uci_result, payload) == GAL_UCI_HEADER_BYTES,
               "uci result payload");
_Static_assert(sizeof(struct gal_cpl) == GAL_CPL_BYTES, "completion size");
_Static_assert(offsetof(struct gal_cpl, ring_phase) == 6, "completion ring and phase");
_Static_assert(offsetof(struct gal_cpl, hit_count) == 8, "completion hit_count");
_Static_assert(offsetof(struct gal_cpl, cycles) == 12, "completion cycles");

#endif

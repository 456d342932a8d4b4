#ifndef LUP_REGS_H
#define LUP_REGS_H

#include <stdint.h>

/* register offsets */
#define LUP_ID                0x000u
#define LUP_BUILD             0x004u
#define LUP_CTRL              0x008u
#define LUP_STATUS            0x00Cu
#define LUP_IRQ_STATUS        0x010u
#define LUP_IRQ_ENABLE        0x014u
#define LUP_HALT_CAUSE        0x018u
#define LUP_WDOG_LIMIT        0x01Cu
#define LUP_SQ_BASE_LO        0x020u
#define LUP_SQ_BASE_HI        0x024u
#define LUP_SQ_TAIL           0x028u
#define LUP_SQ_HEAD           0x02Cu
#define LUP_CQ_BASE_LO        0x030u
#define LUP_CQ_BASE_HI        0x034u
#define LUP_CQ_HEAD           0x038u
#define LUP_CQ_TAIL           0x03Cu
#define LUP_LAST_STATUS       0x040u
#define LUP_LAST_SATURATIONS  0x044u
#define LUP_LAST_FLOORS       0x048u
#define LUP_LAST_GATED        0x04Cu
#define LUP_LAST_SEQUENCE     0x050u
#define LUP_LAST_COOKIE_LO    0x054u
#define LUP_LAST_COOKIE_HI    0x058u

/* ID */
#define LUP_ID_VALUE          0x4C555013u
#define LUP_ID_BLOCK_MASK     0xFFFFFF00u
#define LUP_ID_BLOCK_SHIFT    8
#define LUP_ID_BLOCK          0x4C5550u
#define LUP_ID_MAJOR_MASK     0x000000F0u
#define LUP_ID_MAJOR_SHIFT    4
#define LUP_ID_MINOR_MASK     0x0000000Fu
#define LUP_ID_MINOR_SHIFT    0
#define LUP_VERSION_MAJOR     1u
#define LUP_VERSION_MINOR     3u

/* BUILD */
#define LUP_BUILD_VARIANT_MASK   0x00000001u
#define LUP_BUILD_VARIANT_SHIFT  0
#define LUP_BUILD_VARIANT_FR2    0u
#define LUP_BUILD_VARIANT_FR1    1u
#define LUP_BUILD_FFT_MASK       0x00000002u
#define LUP_BUILD_FFT_SHIFT      1
#define LUP_BUILD_GATING_MASK    0x00000004u
#define LUP_BUILD_GATING_SHIFT   2
#define LUP_BUILD_IRC_MASK       0x00000008u
#define LUP_BUILD_IRC_SHIFT      3
#define LUP_BUILD_CSETS_MASK     0x00000010u
#define LUP_BUILD_CSETS_SHIFT    4
#define LUP_BUILD_SOFT_MASK      0x00000020u
#define LUP_BUILD_SOFT_SHIFT     5
#define LUP_BUILD_LANES_MASK     0x0000FF00u
#define LUP_BUILD_LANES_SHIFT    8
#define LUP_BUILD_ANTENNAS_MASK  0x00FF0000u
#define LUP_BUILD_ANTENNAS_SHIFT 16
#define LUP_BUILD_USERS_MASK     0xFF000000u
#define LUP_BUILD_USERS_SHIFT    24

/* CTRL */
#define LUP_CTRL_ENABLE_MASK     0x00000001u
#define LUP_CTRL_ENABLE_SHIFT    0
#define LUP_CTRL_ABORT_MASK      0x00000002u
#define LUP_CTRL_ABORT_SHIFT     1

/* STATUS */
#define LUP_STATUS_ENABLED_MASK   0x00000001u
#define LUP_STATUS_ENABLED_SHIFT  0
#define LUP_STATUS_BUSY_MASK      0x00000002u
#define LUP_STATUS_BUSY_SHIFT     1
#define LUP_STATUS_STOPPING_MASK  0x00000004u
#define LUP_STATUS_STOPPING_SHIFT 2
#define LUP_STATUS_HALTED_MASK    0x00000008u
#define LUP_STATUS_HALTED_SHIFT   3
#define LUP_STATUS_HUNG_MASK      0x00000010u
#define LUP_STATUS_HUNG_SHIFT     4
#define LUP_STATUS_CQ_FULL_MASK   0x00000020u
#define LUP_STATUS_CQ_FULL_SHIFT  5
#define LUP_STATUS_SLOTS_MASK     0x00000300u
#define LUP_STATUS_SLOTS_SHIFT    8

/* IRQ_STATUS and IRQ_ENABLE */
#define LUP_IRQ_DONE_MASK   0x00000001u
#define LUP_IRQ_DONE_SHIFT  0
#define LUP_IRQ_HALT_MASK   0x00000002u
#define LUP_IRQ_HALT_SHIFT  1
#define LUP_IRQ_WDOG_MASK   0x00000004u
#define LUP_IRQ_WDOG_SHIFT  2

/* HALT_CAUSE */
#define LUP_HALT_CAUSE_MASK        0x000000FFu
#define LUP_HALT_CAUSE_SHIFT       0
#define LUP_HALT_NONE              0u
#define LUP_HALT_ABORT             1u
#define LUP_HALT_DESC_READ_ERROR   2u
#define LUP_HALT_CPL_WRITE_ERROR   3u
#define LUP_HALT_WATCHDOG          4u

/* ring registers */
#define LUP_SQ_BASE_LO_MASK   0xFFFFFF80u
#define LUP_SQ_BASE_LO_MASK_L16 0xFFFFFF00u
#define LUP_CQ_BASE_LO_MASK   0xFFFFFFE0u
#define LUP_BASE_HI_MASK      0x0000FFFFu
#define LUP_RING_INDEX_MASK   0x0000003Fu
#define LUP_RING_ENTRIES      64u

/* LAST_STATUS */
#define LUP_LAST_STATUS_STATUS_MASK   0x000000FFu
#define LUP_LAST_STATUS_STATUS_SHIFT  0
#define LUP_LAST_STATUS_DETAIL_MASK   0x0000FF00u
#define LUP_LAST_STATUS_DETAIL_SHIFT  8
#define LUP_LAST_STATUS_INDEX_MASK    0x00FF0000u
#define LUP_LAST_STATUS_INDEX_SHIFT   16
#define LUP_LAST_STATUS_VALID_MASK    0x80000000u
#define LUP_LAST_STATUS_VALID_SHIFT   31

/* job status of a completion entry */
#define LUP_JOB_OK            0x00u
#define LUP_JOB_DESC_ERROR    0x01u
#define LUP_JOB_READ_ERROR    0x02u
#define LUP_JOB_WRITE_ERROR   0x03u
#define LUP_JOB_ABORTED       0x04u
#define LUP_JOB_TIMEOUT       0x05u

/* descriptor check codes, reported in the detail byte */
#define LUP_DESC_OK           0x00u
#define LUP_DESC_USERS        0x01u
#define LUP_DESC_SYMBOLS      0x02u
#define LUP_DESC_SUBCARRIERS  0x03u
#define LUP_DESC_STRIDE       0x04u
#define LUP_DESC_MODE         0x05u
#define LUP_DESC_BITS         0x06u
#define LUP_DESC_H_BASE       0x07u
#define LUP_DESC_Y_BASE       0x08u
#define LUP_DESC_Y_PITCH      0x09u
#define LUP_DESC_LLR_BASE     0x0Au
#define LUP_DESC_LLR_OVERLAP  0x0Bu
#define LUP_DESC_RESERVED     0x0Cu
#define LUP_DESC_SET_STARTS   0x0Du
#define LUP_DESC_PRIOR_BASE   0x0Eu
#define LUP_DESC_PRIOR_HEADER 0x0Fu

/* descriptor field values */
#define LUP_MAX_USERS         8u
#define LUP_MAX_USERS_L16     16u
#define LUP_MAX_SYMBOLS       13u
#define LUP_MIN_SUBCARRIERS   12u
#define LUP_MAX_SUBCARRIERS   3300u
#define LUP_STRIDE_5          5u
#define LUP_STRIDE_15         15u
#define LUP_MODE_ANTENNA      0u
#define LUP_MODE_BEAMSPACE    1u
#define LUP_BASE_ALIGN        128u
#define LUP_VECTOR_BYTES      256u

/* U users and K interference vectors share the build's user count: K may be
   0 to LUP_MAX_INTERFERENCE(max_users, U), and U + K above it fails the users
   check */
#define LUP_MAX_INTERFERENCE(max_users, users) ((max_users) - (users))

/* channel estimate or interference vector c of basepoint p, with C = U + K
   vectors per basepoint, c below U for a user and from U on for an
   interference vector */
#define LUP_H_OFFSET(columns, p, c) \
  (((uint64_t)(p) * (columns) + (c)) * LUP_VECTOR_BYTES)

/* channel-set starts at 0x38: bit s starts a set at data symbol s, for s from
   1 to S-1, and bit 0 and bits 13 to 15 are reserved */
#define LUP_SET_STARTS_MASK   0x1FFEu
#define LUP_SET_START(s)      (1u << (s))
#define LUP_MAX_SETS          13u

/* the same vector in channel set d of a job with P basepoints */
#define LUP_H_SET_OFFSET(basepoints, columns, d, p, c) \
  LUP_H_OFFSET(columns, (uint64_t)(d) * (basepoints) + (p), c)
#define LUP_ADDR_LIMIT        (1ull << 48)

/* Q of user u sits in word LUP_BITS_WORD(u) of the field at 0x30 (bits for
   users 0 to 7, bits_hi for users 8 to 15 of the 16-layer build) */
#define LUP_BITS_WORD(u)      ((u) / 8u)
#define LUP_BITS_SHIFT(u)     (4u * ((u) % 8u))
#define LUP_BITS_MASK(u)      (0xFu << LUP_BITS_SHIFT(u))

/* options at 0x07 */
#define LUP_OPT_SOFT_INPUT    0x01u

/* prior region of a soft-input job: a 128-byte header with the u16
   precision of user slot u at byte 2u (8 fraction bits), then the word of
   user u, symbol s, group g of a job with G groups and U users */
#define LUP_PRIOR_HEADER_BYTES 128u
#define LUP_PRIOR_WORD_BYTES   128u
#define LUP_PRIOR_ONE          256u
#define LUP_PRIOR_WORD_OFFSET(groups, users, s, g, u) \
  (LUP_PRIOR_HEADER_BYTES + \
   (((uint64_t)(s) * (groups) + (g)) * (users) + (u)) * LUP_PRIOR_WORD_BYTES)
#define LUP_PRIOR_REGION_BYTES(symbols, groups, users) \
  LUP_PRIOR_WORD_OFFSET(groups, users, symbols, 0, 0)

/* descriptor, 128 bytes in the 8-user builds and 256 bytes in the 16-layer
   build, little-endian; SQ_BASE is aligned to the descriptor size */
#define LUP_DESC_BYTES        128u
#define LUP_DESC_BYTES_L16    256u
#define LUP_DESC_BYTES_OF(users) ((users) > LUP_MAX_USERS ? LUP_DESC_BYTES_L16 : LUP_DESC_BYTES)
#define LUP_SQ_BASE_ALIGN     LUP_DESC_BYTES
#define LUP_SQ_BASE_ALIGN_L16 LUP_DESC_BYTES_L16
#define LUP_DESC_OFF_USERS        0x00u
#define LUP_DESC_OFF_SYMBOLS      0x01u
#define LUP_DESC_OFF_STRIDE       0x02u
#define LUP_DESC_OFF_MODE         0x03u
#define LUP_DESC_OFF_SUBCARRIERS  0x04u
#define LUP_DESC_OFF_INTERFERENCE 0x06u
#define LUP_DESC_OFF_OPTIONS      0x07u
#define LUP_DESC_OFF_NOISE_VAR    0x08u
#define LUP_DESC_OFF_THR_DATA     0x0Cu
#define LUP_DESC_OFF_THR_MATRIX   0x0Eu
#define LUP_DESC_OFF_H_BASE       0x10u
#define LUP_DESC_OFF_Y_BASE       0x18u
#define LUP_DESC_OFF_Y_PITCH      0x20u
#define LUP_DESC_OFF_COOKIE       0x28u
#define LUP_DESC_OFF_BITS         0x30u
#define LUP_DESC_OFF_BITS_HI      0x34u
#define LUP_DESC_OFF_SET_STARTS   0x38u
#define LUP_DESC_OFF_PRIOR_BASE   0x3Au
#define LUP_DESC_OFF_LLR_BASE     0x40u
#define LUP_DESC_OFF_LLR_BASE_U(u) (LUP_DESC_OFF_LLR_BASE + 8u * (u))
#define LUP_DESC_OFF_RESERVED_L16 0xC0u

struct lup_desc {
  uint8_t  users;
  uint8_t  symbols;
  uint8_t  stride;
  uint8_t  mode;
  uint16_t subcarriers;
  uint8_t  interference;
  uint8_t  options;
  uint32_t noise_var;
  uint16_t thr_data;
  uint16_t thr_matrix;
  uint64_t h_base;
  uint64_t y_base;
  uint64_t y_pitch;
  uint64_t cookie;
  uint32_t bits;
  uint8_t  reserved1[4];
  uint16_t set_starts;
  uint8_t  prior_base[6];
  uint64_t llr_base[8];
} __attribute__((packed));

/* descriptor of the 16-layer build */
struct lup_desc_l16 {
  uint8_t  users;
  uint8_t  symbols;
  uint8_t  stride;
  uint8_t  mode;
  uint16_t subcarriers;
  uint8_t  interference;
  uint8_t  options;
  uint32_t noise_var;
  uint16_t thr_data;
  uint16_t thr_matrix;
  uint64_t h_base;
  uint64_t y_base;
  uint64_t y_pitch;
  uint64_t cookie;
  uint32_t bits;
  uint32_t bits_hi;
  uint16_t set_starts;
  uint8_t  prior_base[6];
  uint64_t llr_base[16];
  uint8_t  reserved2[64];
} __attribute__((packed));

/* completion entry, 32 bytes, little-endian */
#define LUP_CPL_BYTES         32u
#define LUP_CPL_OFF_COOKIE        0x00u
#define LUP_CPL_OFF_STATUS        0x08u
#define LUP_CPL_OFF_DETAIL        0x09u
#define LUP_CPL_OFF_INDEX         0x0Au
#define LUP_CPL_OFF_SATURATIONS   0x0Cu
#define LUP_CPL_OFF_FLOORS        0x10u
#define LUP_CPL_OFF_GATED         0x14u
#define LUP_CPL_OFF_SEQUENCE      0x18u

struct lup_cpl {
  uint64_t cookie;
  uint8_t  status;
  uint8_t  detail;
  uint8_t  index;
  uint8_t  reserved0;
  uint32_t saturations;
  uint32_t floors;
  uint32_t gated;
  uint32_t sequence;
  uint32_t reserved1;
} __attribute__((packed));

#if defined(__STDC_VERSION__) && __STDC_VERSION__ >= 201112L
_Static_assert(sizeof(struct lup_desc) == LUP_DESC_BYTES, "descriptor size");
_Static_assert(sizeof(struct lup_desc_l16) == LUP_DESC_BYTES_L16, "16-layer descriptor size");
_Static_assert(sizeof(struct lup_cpl) == LUP_CPL_BYTES, "completion size");
#endif

#endif

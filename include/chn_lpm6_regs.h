/* =============================================================================
 * chn_lpm6_regs.h : IPv6 engine register offsets, fields and resets
 * =============================================================================
 */

#ifndef CHN_LPM6_REGS_H
#define CHN_LPM6_REGS_H

#include <stdint.h>

/* =============================================================================
 * Identification and status
 * =============================================================================
 */

#define CHN6_ID                          0x0000u
#define CHN6_ID_RESET                    0x43484E36u

#define CHN6_BUILD                       0x0004u
#define CHN6_BUILD_NUM_PORTS_SHIFT       0u
#define CHN6_BUILD_NUM_PORTS_MASK        0x0000000Fu
#define CHN6_BUILD_NUM_VRF_SHIFT         16u
#define CHN6_BUILD_NUM_VRF_MASK          0x001F0000u

#define CHN6_STATUS                      0x0008u
#define CHN6_STATUS_INIT_DONE_SHIFT      0u
#define CHN6_STATUS_INIT_DONE_MASK       0x00000001u
#define CHN6_STATUS_RESET                0x00000000u

/* =============================================================================
 * Configuration
 * =============================================================================
 */

/* Bits of absent VRFs read as 0 and ignore writes */
#define CHN6_VRF_ENABLE                  0x0010u
#define CHN6_VRF_ENABLE_MASK             0x0000FFFFu
#define CHN6_VRF_ENABLE_RESET(num_vrf)   ((uint32_t)((1ul << (num_vrf)) - 1u))

/* Values 0 and 1 are refused with pslverr */
#define CHN6_MERGE_SHARE                 0x0018u
#define CHN6_MERGE_SHARE_SHIFT           0u
#define CHN6_MERGE_SHARE_MASK            0x0000001Fu
#define CHN6_MERGE_SHARE_MIN             2u
#define CHN6_MERGE_SHARE_RESET           0x00000008u

/* Weight 0 is refused with pslverr */
#define CHN6_PORT_WEIGHT(p)              (0x0020u + 4u * (uint32_t)(p))
#define CHN6_PORT_WEIGHT_SHIFT           0u
#define CHN6_PORT_WEIGHT_MASK            0x000000FFu
#define CHN6_PORT_WEIGHT_RESET           0x00000001u

/* =============================================================================
 * Pool query
 * =============================================================================
 */

/* Pool numbers: LF1 is 0, C_k is 2k - 3 and LF_k is 2k - 2 for k = 2..15 */
#define CHN6_POOL_LF1                    0u
#define CHN6_POOL_CHUNK(k)               (2u * (uint32_t)(k) - 3u)
#define CHN6_POOL_LEAF(k)                (2u * (uint32_t)(k) - 2u)
#define CHN6_NUM_POOLS                   29u

/* A pool above 28 or an absent VRF is refused with pslverr. The four
 * registers below may hold the bus for two cycles after a write of the
 * selection, and read their reset values until STATUS.INIT_DONE is set.
 */
#define CHN6_POOL_SELECT                 0x0040u
#define CHN6_POOL_SELECT_POOL_SHIFT      0u
#define CHN6_POOL_SELECT_POOL_MASK       0x0000001Fu
#define CHN6_POOL_SELECT_VRF_SHIFT       8u
#define CHN6_POOL_SELECT_VRF_MASK        0x00000F00u

#define CHN6_POOL_PAGES                  0x0044u
#define CHN6_POOL_FREE                   0x0048u
#define CHN6_POOL_OWNED                  0x004Cu
#define CHN6_POOL_HELD                   0x0050u
#define CHN6_POOL_COUNT_MASK             0x00001FFFu

/* =============================================================================
 * Per-VRF limits and routes
 * =============================================================================
 */

/* Fractions of every pool in 1/256 steps, values above 256 act as 256 */
#define CHN6_VRF_MIN(v)                  (0x0100u + 8u * (uint32_t)(v))
#define CHN6_VRF_MAX(v)                  (0x0104u + 8u * (uint32_t)(v))
#define CHN6_VRF_LIMIT_MASK              0x000001FFu
#define CHN6_VRF_MIN_RESET               0x00000000u
#define CHN6_VRF_MAX_RESET               0x00000100u

#define CHN6_VRF_ROUTES(v)               (0x0200u + 4u * (uint32_t)(v))
#define CHN6_VRF_ROUTES_MASK             0x0003FFFFu

/* =============================================================================
 * Counters
 * =============================================================================
 */

#define CHN6_LOOKUPS(p)                  (0x0500u + 8u * (uint32_t)(p))
#define CHN6_HITS(p)                     (0x0504u + 8u * (uint32_t)(p))
#define CHN6_STS_OK                      0x0540u
#define CHN6_STS_QUOTA                   0x0544u
#define CHN6_STS_FULL                    0x0548u
#define CHN6_STS_MALFORMED               0x054Cu
#define CHN6_MERGES                      0x0550u

/* A write to DELTA_PEAK sets it to the current occupancy */
#define CHN6_DELTA_OCC                   0x0554u
#define CHN6_DELTA_PEAK                  0x0558u
#define CHN6_DELTA_MASK                  0x000001FFu

/* =============================================================================
 * Command and status beats
 * =============================================================================
 */

#define CHN6_OP_ADD                      1u
#define CHN6_OP_MODIFY                   2u
#define CHN6_OP_DELETE                   3u

#define CHN6_STS_CODE_OK                 0u
#define CHN6_STS_CODE_QUOTA              1u
#define CHN6_STS_CODE_FULL               2u
#define CHN6_STS_CODE_MALFORMED          3u

/* Beat 0 of a command; beat 1 carries the prefix, bits 127:0 */
#define CHN6_CMD_OPCODE_SHIFT            0u
#define CHN6_CMD_VRF_SHIFT               4u
#define CHN6_CMD_LEN_SHIFT               8u
#define CHN6_CMD_SEQ_SHIFT               16u
#define CHN6_CMD_NH_SHIFT                32u
#define CHN6_CMD_FB_LEN_SHIFT            48u
#define CHN6_CMD_FB_VALID_SHIFT          56u
#define CHN6_CMD_FB_NH_SHIFT             58u

#define CHN6_STS_SEQ_SHIFT               0u
#define CHN6_STS_SEQ_MASK                0x0000FFFFu
#define CHN6_STS_CODE_SHIFT              16u
#define CHN6_STS_CODE_MASK               0x00070000u

#endif

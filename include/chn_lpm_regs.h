/* =============================================================================
 * chn_lpm_regs.h : Chinle-LPM register offsets, fields and reset values
 * =============================================================================
 */

#ifndef CHN_LPM_REGS_H
#define CHN_LPM_REGS_H

#include <stdint.h>

/* =============================================================================
 * Identification and status
 * =============================================================================
 */

#define CHN_ID                          0x0000u
#define CHN_ID_RESET                    0x43484E4Cu

#define CHN_BUILD                       0x0004u
#define CHN_BUILD_NUM_PORTS_SHIFT       0u
#define CHN_BUILD_NUM_PORTS_MASK        0x0000000Fu
#define CHN_BUILD_RPF_SHIFT             8u
#define CHN_BUILD_RPF_MASK              0x00000100u
#define CHN_BUILD_NUM_VRF_SHIFT         16u
#define CHN_BUILD_NUM_VRF_MASK          0x001F0000u

#define CHN_STATUS                      0x0008u
#define CHN_STATUS_INIT_DONE_SHIFT      0u
#define CHN_STATUS_INIT_DONE_MASK       0x00000001u
#define CHN_STATUS_RESET                0x00000000u

/* =============================================================================
 * Configuration
 * =============================================================================
 */

/* Bits of absent VRFs read as 0 and ignore writes */
#define CHN_VRF_ENABLE                  0x0010u
#define CHN_VRF_ENABLE_MASK             0x0000FFFFu
#define CHN_VRF_ENABLE_RESET(num_vrf)   ((uint32_t)((1ul << (num_vrf)) - 1u))

#define CHN_RPF_STRICT                  0x0014u
#define CHN_RPF_STRICT_MASK             0x0000FFFFu
#define CHN_RPF_STRICT_RESET            0x00000000u

/* Values 0 and 1 are refused with pslverr */
#define CHN_MERGE_SHARE                 0x0018u
#define CHN_MERGE_SHARE_SHIFT           0u
#define CHN_MERGE_SHARE_MASK            0x0000001Fu
#define CHN_MERGE_SHARE_MIN             2u
#define CHN_MERGE_SHARE_RESET           0x00000008u

/* Weight 0 is refused with pslverr, ports at or above NUM_PORTS are unmapped */
#define CHN_PORT_WEIGHT(p)              (0x0020u + 4u * (uint32_t)(p))
#define CHN_PORT_WEIGHT_SHIFT           0u
#define CHN_PORT_WEIGHT_MASK            0x000000FFu
#define CHN_PORT_WEIGHT_RESET           0x00000001u

/* =============================================================================
 * Next-hop-to-port table, rpf2 build only
 * =============================================================================
 */

#define CHN_NH_PORT_ADDR                0x0040u
#define CHN_NH_PORT_ADDR_SHIFT          0u
#define CHN_NH_PORT_ADDR_MASK           0x00003FFFu
#define CHN_NH_PORT_ADDR_RESET          0x00000000u

/* Accesses wait until the table has answered; unmapped in the lpm4 build */
#define CHN_NH_PORT_DATA                0x0044u
#define CHN_NH_PORT_DATA_PORT_SHIFT     0u
#define CHN_NH_PORT_DATA_PORT_MASK      0x000000FFu
#define CHN_NH_PORT_DATA_VALID_SHIFT    8u
#define CHN_NH_PORT_DATA_VALID_MASK     0x00000100u

/* =============================================================================
 * Per-VRF pool limits and usage (v below NUM_VRF, k a pool number)
 * =============================================================================
 */

#define CHN_POOL_LF1                    0u
#define CHN_POOL_C2                     1u
#define CHN_POOL_LF2                    2u
#define CHN_POOL_C3                     3u
#define CHN_POOL_LF3                    4u
#define CHN_NUM_POOLS                   5u

/* Reset value: minimum 0, maximum the pool size in words */
#define CHN_POOL_LIMIT(v, k)            (0x0100u + 0x20u * (uint32_t)(v) + 4u * (uint32_t)(k))
#define CHN_POOL_LIMIT_MIN_SHIFT        0u
#define CHN_POOL_LIMIT_MIN_MASK         0x0000FFFFu
#define CHN_POOL_LIMIT_MAX_SHIFT        16u
#define CHN_POOL_LIMIT_MAX_MASK         0xFFFF0000u
#define CHN_POOL_LIMIT_RESET(words)     ((uint32_t)(words) << CHN_POOL_LIMIT_MAX_SHIFT)

#define CHN_POOL_USAGE(v, k)            (0x0300u + 0x20u * (uint32_t)(v) + 4u * (uint32_t)(k))
#define CHN_POOL_USAGE_OWNED_SHIFT      0u
#define CHN_POOL_USAGE_OWNED_MASK       0x0000FFFFu
#define CHN_POOL_USAGE_HELD_SHIFT       16u
#define CHN_POOL_USAGE_HELD_MASK        0xFFFF0000u
#define CHN_POOL_USAGE_RESET            0x00000000u

/* Pool sizes in words of the full-size build */
#define CHN_POOL_WORDS_LF1              16384u
#define CHN_POOL_WORDS_C2               16384u
#define CHN_POOL_WORDS_LF2              32768u
#define CHN_POOL_WORDS_C3               16384u
#define CHN_POOL_WORDS_LF3              16384u

/* =============================================================================
 * Counters, cleared by any write
 * =============================================================================
 */

#define CHN_LOOKUPS(p)                  (0x0500u + 8u * (uint32_t)(p))
#define CHN_HITS(p)                     (0x0504u + 8u * (uint32_t)(p))
#define CHN_STS_OK                      0x0540u
#define CHN_STS_QUOTA                   0x0544u
#define CHN_STS_FULL                    0x0548u
#define CHN_STS_MALFORMED               0x054Cu
#define CHN_MERGES                      0x0550u
#define CHN_RPF_FAIL                    0x055Cu
#define CHN_COUNTER_RESET               0x00000000u

/* Read-only occupancy, and its peak that a write restarts from the current value */
#define CHN_DELTA_OCC                   0x0554u
#define CHN_DELTA_PEAK                  0x0558u
#define CHN_DELTA_COUNT_SHIFT           0u
#define CHN_DELTA_COUNT_MASK            0x000001FFu

/* =============================================================================
 * Pool totals, read only
 * =============================================================================
 */

#define CHN_POOL_FREE(k)                (0x0560u + 4u * (uint32_t)(k))
#define CHN_POOL_LIVE(k)                (0x0580u + 4u * (uint32_t)(k))
#define CHN_POOL_CHARGED(k)             (0x05A0u + 4u * (uint32_t)(k))
#define CHN_POOL_WORDS_SHIFT            0u
#define CHN_POOL_WORDS_MASK             0x0001FFFFu

#endif /* CHN_LPM_REGS_H */

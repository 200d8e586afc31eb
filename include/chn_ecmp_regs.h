/* =============================================================================
 * chn_ecmp_regs.h : ECMP resolver register offsets, fields and reset values
 * =============================================================================
 */

#ifndef CHN_ECMP_REGS_H
#define CHN_ECMP_REGS_H

#include <stdint.h>

/* =============================================================================
 * Identification and status
 * =============================================================================
 */

#define CHN_ECMP_ID                         0x0000u
#define CHN_ECMP_ID_RESET                   0x45434D50u

#define CHN_ECMP_BUILD                      0x0004u
#define CHN_ECMP_BUILD_PORTS_SHIFT          0u
#define CHN_ECMP_BUILD_PORTS_MASK           0x0000000Fu
#define CHN_ECMP_BUILD_BUCKETS_LOG_SHIFT    8u
#define CHN_ECMP_BUILD_BUCKETS_LOG_MASK     0x00000F00u
#define CHN_ECMP_BUILD_BUCKETS_LOG_BASE     12u
#define CHN_ECMP_BUILD_RESET                0x00000404u

#define CHN_ECMP_STATUS                     0x0008u
#define CHN_ECMP_STATUS_INIT_DONE_SHIFT     0u
#define CHN_ECMP_STATUS_INIT_DONE_MASK      0x00000001u
#define CHN_ECMP_STATUS_BUSY_SHIFT          1u
#define CHN_ECMP_STATUS_BUSY_MASK           0x00000002u
#define CHN_ECMP_STATUS_RESET               0x00000000u

/* =============================================================================
 * Configuration, a write of an illegal value is refused with pslverr
 * =============================================================================
 */

/* A multiple of 1,024, written only while no lookup or command is in flight */
#define CHN_ECMP_GROUP_BASE                 0x0010u
#define CHN_ECMP_GROUP_BASE_SHIFT           0u
#define CHN_ECMP_GROUP_BASE_MASK            0x00003FFFu
#define CHN_ECMP_GROUP_BASE_ALIGN           1024u
#define CHN_ECMP_GROUP_BASE_RESET           0x00003C00u

#define CHN_ECMP_MAINT_SHARE                0x0014u
#define CHN_ECMP_MAINT_SHARE_SHIFT          0u
#define CHN_ECMP_MAINT_SHARE_MASK           0x0000001Fu
#define CHN_ECMP_MAINT_SHARE_MIN            2u
#define CHN_ECMP_MAINT_SHARE_RESET          0x00000008u

#define CHN_ECMP_PORT_WEIGHT(p)             (0x0020u + 4u * (uint32_t)(p))
#define CHN_ECMP_PORT_WEIGHT_SHIFT          0u
#define CHN_ECMP_PORT_WEIGHT_MASK           0x000000FFu
#define CHN_ECMP_PORT_WEIGHT_RESET          0x00000001u

#define CHN_ECMP_PORTS                      4u

/* =============================================================================
 * Counters, cleared by any write
 * =============================================================================
 */

#define CHN_ECMP_LOOKUPS(p)                 (0x0040u + 4u * (uint32_t)(p))
#define CHN_ECMP_RESOLVED                   0x0050u
#define CHN_ECMP_UNRESOLVED                 0x0054u
#define CHN_ECMP_STS_COUNT(c)               (0x0060u + 4u * (uint32_t)(c))
#define CHN_ECMP_REWRITES                   0x0080u
#define CHN_ECMP_COUNTER_RESET              0x00000000u

/* Status codes, also the index c of CHN_ECMP_STS_COUNT */
#define CHN_ECMP_STS_OK                     0u
#define CHN_ECMP_STS_MALFORMED              1u
#define CHN_ECMP_STS_ABSENT                 2u
#define CHN_ECMP_STS_EXISTS                 3u
#define CHN_ECMP_STS_FULL                   4u
#define CHN_ECMP_STS_LIMIT                  5u
#define CHN_ECMP_STS_CODES                  6u

/* =============================================================================
 * Table occupancy, read only
 * =============================================================================
 */

#define CHN_ECMP_FREE_BUCKETS               0x0084u
#define CHN_ECMP_FREE_BUCKETS_SHIFT         0u
#define CHN_ECMP_FREE_BUCKETS_MASK          0x0001FFFFu
#define CHN_ECMP_FREE_BUCKETS_RESET         0x00010000u

#define CHN_ECMP_GROUPS                     0x0088u
#define CHN_ECMP_GROUPS_SHIFT               0u
#define CHN_ECMP_GROUPS_MASK                0x000007FFu
#define CHN_ECMP_GROUPS_RESET               0x00000000u

#endif /* CHN_ECMP_REGS_H */

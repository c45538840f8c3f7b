/* ============================================================================
 * aks_lpm_regs.h
 * Control port register offsets and fields
 * ============================================================================
 */

#ifndef AKS_LPM_REGS_H
#define AKS_LPM_REGS_H

/* ----------------------------------------------------------------------------
 * Register offsets
 * ----------------------------------------------------------------------------
 */
#define AKS_LPM_REG_ID                    0x000u
#define AKS_LPM_REG_BUILD                 0x004u
#define AKS_LPM_REG_GROUP_COUNT           0x008u
#define AKS_LPM_REG_CTRL                  0x010u
#define AKS_LPM_REG_STATUS                0x014u
#define AKS_LPM_REG_TABLE_BASE            0x018u
#define AKS_LPM_REG_GROUP_BASE            0x01Cu
#define AKS_LPM_REG_CMD_CTRL              0x020u
#define AKS_LPM_REG_CMD_PREFIX            0x024u
#define AKS_LPM_REG_CMD_NEXT_HOP          0x028u
#define AKS_LPM_REG_CMD_COVER_NEXT_HOP    0x02Cu
#define AKS_LPM_REG_CMD_PUSH              0x030u
#define AKS_LPM_REG_CMD_LEVEL             0x034u
#define AKS_LPM_REG_STATUS_POP            0x038u
#define AKS_LPM_REG_INT_STATUS            0x040u
#define AKS_LPM_REG_INT_ENABLE            0x044u
#define AKS_LPM_REG_DEFAULT_ROUTE(vrf)    (0x080u + 4u * (unsigned)(vrf))
#define AKS_LPM_REG_KEYS_IN(stream)       (0x100u + 4u * (unsigned)(stream))
#define AKS_LPM_REG_RESULTS_OUT(stream)   (0x108u + 4u * (unsigned)(stream))
#define AKS_LPM_REG_HITS                  0x110u
#define AKS_LPM_REG_MISSES                0x114u
#define AKS_LPM_REG_LOOKUP_ERRORS         0x118u
#define AKS_LPM_REG_CMD_DONE(code)        (0x120u + 4u * (unsigned)(code))
#define AKS_LPM_REG_GROUPS_FREE           0x140u
#define AKS_LPM_REG_GROUPS_ALLOCATED      0x144u
#define AKS_LPM_REG_GROUPS_QUARANTINED    0x148u
#define AKS_LPM_REG_GROUPS_LOST           0x14Cu

/* ----------------------------------------------------------------------------
 * Sizes
 * ----------------------------------------------------------------------------
 */
#define AKS_LPM_VRF_MAX                   16u
#define AKS_LPM_STREAM_MAX                2u
#define AKS_LPM_CMD_FIFO_DEPTH            16u
#define AKS_LPM_STATUS_FIFO_DEPTH         16u

/* ----------------------------------------------------------------------------
 * Identification
 * ----------------------------------------------------------------------------
 */
#define AKS_LPM_ID_VALUE                  0x414B4C50u

#define AKS_LPM_BUILD_VERSION_SHIFT       16u
#define AKS_LPM_BUILD_VERSION_MASK        0xFFFF0000u
#define AKS_LPM_BUILD_VRF_COUNT_SHIFT     8u
#define AKS_LPM_BUILD_VRF_COUNT_MASK      0x0000FF00u
#define AKS_LPM_BUILD_STREAM_COUNT_SHIFT  0u
#define AKS_LPM_BUILD_STREAM_COUNT_MASK   0x000000FFu
#define AKS_LPM_BUILD_VERSION_VALUE       0x0103u

#define AKS_LPM_GROUP_COUNT_SHIFT         0u
#define AKS_LPM_GROUP_COUNT_MASK          0x0001FFFFu

/* ----------------------------------------------------------------------------
 * Control, status and table bases
 * ----------------------------------------------------------------------------
 */
#define AKS_LPM_CTRL_ENABLE_SHIFT         0u
#define AKS_LPM_CTRL_ENABLE_MASK          0x00000001u

#define AKS_LPM_STATUS_IDLE_SHIFT         0u
#define AKS_LPM_STATUS_IDLE_MASK          0x00000001u
#define AKS_LPM_STATUS_ALLOC_READY_SHIFT  1u
#define AKS_LPM_STATUS_ALLOC_READY_MASK   0x00000002u

#define AKS_LPM_TABLE_BASE_SHIFT          0u
#define AKS_LPM_TABLE_BASE_MASK           0x0000000Fu
#define AKS_LPM_GROUP_BASE_SHIFT          0u
#define AKS_LPM_GROUP_BASE_MASK           0x000000FFu

/* ----------------------------------------------------------------------------
 * Command staging and levels
 * ----------------------------------------------------------------------------
 */
#define AKS_LPM_CMD_CTRL_OP_SHIFT         0u
#define AKS_LPM_CMD_CTRL_OP_MASK          0x00000001u
#define AKS_LPM_CMD_CTRL_VRF_SHIFT        8u
#define AKS_LPM_CMD_CTRL_VRF_MASK         0x00000F00u
#define AKS_LPM_CMD_CTRL_LENGTH_SHIFT     16u
#define AKS_LPM_CMD_CTRL_LENGTH_MASK      0x003F0000u
#define AKS_LPM_CMD_CTRL_COVER_SHIFT      24u
#define AKS_LPM_CMD_CTRL_COVER_MASK       0x3F000000u

#define AKS_LPM_CMD_OP_ADD                0u
#define AKS_LPM_CMD_OP_DELETE             1u

#define AKS_LPM_CMD_NEXT_HOP_SHIFT        0u
#define AKS_LPM_CMD_NEXT_HOP_MASK         0x00FFFFFFu

#define AKS_LPM_CMD_LEVEL_CMD_SHIFT       0u
#define AKS_LPM_CMD_LEVEL_CMD_MASK        0x0000001Fu
#define AKS_LPM_CMD_LEVEL_STATUS_SHIFT    8u
#define AKS_LPM_CMD_LEVEL_STATUS_MASK     0x00001F00u
#define AKS_LPM_CMD_LEVEL_SEQ_SHIFT       16u
#define AKS_LPM_CMD_LEVEL_SEQ_MASK        0xFFFF0000u

/* ----------------------------------------------------------------------------
 * Command status
 * ----------------------------------------------------------------------------
 */
#define AKS_LPM_STATUS_POP_VALID_SHIFT    31u
#define AKS_LPM_STATUS_POP_VALID_MASK     0x80000000u
#define AKS_LPM_STATUS_POP_CODE_SHIFT     24u
#define AKS_LPM_STATUS_POP_CODE_MASK      0x07000000u
#define AKS_LPM_STATUS_POP_SEQ_SHIFT      0u
#define AKS_LPM_STATUS_POP_SEQ_MASK       0x0000FFFFu

#define AKS_LPM_CODE_OK                   0u
#define AKS_LPM_CODE_BAD_COMMAND          1u
#define AKS_LPM_CODE_NOT_FOUND            2u
#define AKS_LPM_CODE_NO_GROUP             3u
#define AKS_LPM_CODE_MEMORY_ERROR         4u
#define AKS_LPM_CODE_COUNT                5u

/* ----------------------------------------------------------------------------
 * Interrupt status and enable
 * ----------------------------------------------------------------------------
 */
#define AKS_LPM_INT_CMD_STATUS_SHIFT      0u
#define AKS_LPM_INT_CMD_STATUS_MASK       0x00000001u
#define AKS_LPM_INT_CMD_FAILED_SHIFT      1u
#define AKS_LPM_INT_CMD_FAILED_MASK       0x00000002u
#define AKS_LPM_INT_LOOKUP_ERROR_SHIFT    2u
#define AKS_LPM_INT_LOOKUP_ERROR_MASK     0x00000004u

/* ----------------------------------------------------------------------------
 * Default routes
 * ----------------------------------------------------------------------------
 */
#define AKS_LPM_DEFAULT_ROUTE_VALID_SHIFT 31u
#define AKS_LPM_DEFAULT_ROUTE_VALID_MASK  0x80000000u
#define AKS_LPM_DEFAULT_ROUTE_HOP_SHIFT   0u
#define AKS_LPM_DEFAULT_ROUTE_HOP_MASK    0x00FFFFFFu

/* ----------------------------------------------------------------------------
 * Group counts
 * ----------------------------------------------------------------------------
 */
#define AKS_LPM_GROUPS_SHIFT              0u
#define AKS_LPM_GROUPS_MASK               0x0001FFFFu

/* A read of GROUPS_FREE captures the allocated and quarantined counts of the
 * same cycle, and GROUPS_ALLOCATED and GROUPS_QUARANTINED return only those
 * captured values. Read GROUPS_FREE first so that the three sum to
 * GROUP_COUNT. read32 is the caller's accessor, taking a register offset.
 */
#define AKS_LPM_READ_GROUP_COUNTS(read32, free, allocated, quarantined)       \
  do {                                                                        \
    (free)        = (read32)(AKS_LPM_REG_GROUPS_FREE) & AKS_LPM_GROUPS_MASK;  \
    (allocated)   = (read32)(AKS_LPM_REG_GROUPS_ALLOCATED) &                  \
                    AKS_LPM_GROUPS_MASK;                                      \
    (quarantined) = (read32)(AKS_LPM_REG_GROUPS_QUARANTINED) &                \
                    AKS_LPM_GROUPS_MASK;                                      \
  } while (0)

#endif /* AKS_LPM_REGS_H */

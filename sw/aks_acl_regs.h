/* ============================================================================
 * aks_acl_regs.h
 * Control port register offsets and fields
 * ============================================================================
 */

#ifndef AKS_ACL_REGS_H
#define AKS_ACL_REGS_H

/* ----------------------------------------------------------------------------
 * Register offsets
 * ----------------------------------------------------------------------------
 */
#define AKS_ACL_REG_ID                      0x000u
#define AKS_ACL_REG_BUILD                   0x004u
#define AKS_ACL_REG_SIZE                    0x008u
#define AKS_ACL_REG_CTRL                    0x010u
#define AKS_ACL_REG_STATUS                  0x014u
#define AKS_ACL_REG_UPDATE_WAIT             0x018u
#define AKS_ACL_REG_CMD_VALUE(word)         (0x020u + 4u * (unsigned)(word))
#define AKS_ACL_REG_CMD_MASK(word)          (0x040u + 4u * (unsigned)(word))
#define AKS_ACL_REG_CMD_PRIORITY            0x060u
#define AKS_ACL_REG_CMD_ACTION              0x064u
#define AKS_ACL_REG_CMD_RANGE               0x068u
#define AKS_ACL_REG_COMMAND                 0x070u
#define AKS_ACL_REG_CMD_LEVEL               0x074u
#define AKS_ACL_REG_STATUS_POP              0x078u
#define AKS_ACL_REG_STATUS_INDEX            0x07Cu
#define AKS_ACL_REG_STATUS_PAYLOAD(word)    (0x080u + 4u * (unsigned)(word))
#define AKS_ACL_REG_INT_STATUS              0x090u
#define AKS_ACL_REG_INT_ENABLE              0x094u
#define AKS_ACL_REG_KEYS_IN                 0x100u
#define AKS_ACL_REG_RESULTS_OUT             0x104u
#define AKS_ACL_REG_HITS                    0x108u
#define AKS_ACL_REG_MISSES                  0x10Cu
#define AKS_ACL_REG_BUBBLES                 0x110u
#define AKS_ACL_REG_CMD_REFUSED             0x114u
#define AKS_ACL_REG_STATUS_CODE(code)       (0x120u + 4u * (unsigned)(code))

/* ----------------------------------------------------------------------------
 * Sizes
 * ----------------------------------------------------------------------------
 */
#define AKS_ACL_ENTRY_MIN                   64u
#define AKS_ACL_ENTRY_MAX                   1024u
#define AKS_ACL_BANK_MAX                    8u
#define AKS_ACL_RANGE_COUNT                 16u
#define AKS_ACL_CMD_FIFO_DEPTH              4u
#define AKS_ACL_STATUS_FIFO_DEPTH           16u
#define AKS_ACL_MATCH_BITS                  144u
#define AKS_ACL_MATCH_WORDS                 5u
#define AKS_ACL_PAYLOAD_WORDS               4u

/* ----------------------------------------------------------------------------
 * Identification and build size
 * ----------------------------------------------------------------------------
 */
#define AKS_ACL_ID_VALUE                    0x414B4143u

#define AKS_ACL_BUILD_VERSION_SHIFT         16u
#define AKS_ACL_BUILD_VERSION_MASK          0xFFFF0000u
#define AKS_ACL_BUILD_VERSION_VALUE         0x0101u

#define AKS_ACL_SIZE_ENTRY_COUNT_SHIFT      0u
#define AKS_ACL_SIZE_ENTRY_COUNT_MASK       0x000007FFu
#define AKS_ACL_SIZE_BANK_COUNT_SHIFT       16u
#define AKS_ACL_SIZE_BANK_COUNT_MASK        0x000F0000u
#define AKS_ACL_SIZE_RANGE_COUNT_SHIFT      24u
#define AKS_ACL_SIZE_RANGE_COUNT_MASK       0x1F000000u

/* ----------------------------------------------------------------------------
 * Control, status and update wait
 * ----------------------------------------------------------------------------
 */
#define AKS_ACL_CTRL_ENABLE_SHIFT           0u
#define AKS_ACL_CTRL_ENABLE_MASK            0x00000001u

#define AKS_ACL_STATUS_IDLE_SHIFT           0u
#define AKS_ACL_STATUS_IDLE_MASK            0x00000001u
#define AKS_ACL_STATUS_READY_SHIFT          1u
#define AKS_ACL_STATUS_READY_MASK           0x00000002u

#define AKS_ACL_UPDATE_WAIT_SHIFT           0u
#define AKS_ACL_UPDATE_WAIT_MASK            0x0000003Fu
#define AKS_ACL_UPDATE_WAIT_MIN             1u
#define AKS_ACL_UPDATE_WAIT_MAX             32u
#define AKS_ACL_UPDATE_WAIT_RESET           16u

/* ----------------------------------------------------------------------------
 * Match key bit places, as used by CMD_VALUE and CMD_MASK
 * ----------------------------------------------------------------------------
 */
#define AKS_ACL_KEY_SRC_ADDR_LSB            0u
#define AKS_ACL_KEY_SRC_ADDR_BITS           32u
#define AKS_ACL_KEY_DST_ADDR_LSB            32u
#define AKS_ACL_KEY_DST_ADDR_BITS           32u
#define AKS_ACL_KEY_SRC_PORT_LSB            64u
#define AKS_ACL_KEY_SRC_PORT_BITS           16u
#define AKS_ACL_KEY_DST_PORT_LSB            80u
#define AKS_ACL_KEY_DST_PORT_BITS           16u
#define AKS_ACL_KEY_PROTOCOL_LSB            96u
#define AKS_ACL_KEY_PROTOCOL_BITS           8u
#define AKS_ACL_KEY_DSCP_LSB                104u
#define AKS_ACL_KEY_DSCP_BITS               6u
#define AKS_ACL_KEY_TCP_FLAGS_LSB           110u
#define AKS_ACL_KEY_TCP_FLAGS_BITS          8u
#define AKS_ACL_KEY_FRAGMENT_BIT            118u
#define AKS_ACL_KEY_LATER_FRAGMENT_BIT      119u
#define AKS_ACL_KEY_LIST_LSB                120u
#define AKS_ACL_KEY_LIST_BITS               8u
#define AKS_ACL_KEY_RANGE_LSB               128u
#define AKS_ACL_KEY_RANGE_BIT(checker)      (128u + (unsigned)(checker))

/* Word w of CMD_VALUE or CMD_MASK holds match key bits 32w + 31 to 32w. Only
 * bits 15:0 of word 4 are defined.
 */
#define AKS_ACL_CMD_WORD4_MASK              0x0000FFFFu

/* ----------------------------------------------------------------------------
 * Command staging
 * ----------------------------------------------------------------------------
 */
#define AKS_ACL_CMD_PRIORITY_SHIFT          0u
#define AKS_ACL_CMD_PRIORITY_MASK           0x0000FFFFu

#define AKS_ACL_CMD_RANGE_LOW_SHIFT         0u
#define AKS_ACL_CMD_RANGE_LOW_MASK          0x0000FFFFu
#define AKS_ACL_CMD_RANGE_HIGH_SHIFT        16u
#define AKS_ACL_CMD_RANGE_HIGH_MASK         0xFFFF0000u

/* ----------------------------------------------------------------------------
 * COMMAND fields and opcodes
 * ----------------------------------------------------------------------------
 */
#define AKS_ACL_COMMAND_OPCODE_SHIFT        0u
#define AKS_ACL_COMMAND_OPCODE_MASK         0x0000000Fu
#define AKS_ACL_COMMAND_CLEAR_SHIFT         8u
#define AKS_ACL_COMMAND_CLEAR_MASK          0x00000100u
#define AKS_ACL_COMMAND_RANGE_ENABLE_SHIFT  12u
#define AKS_ACL_COMMAND_RANGE_ENABLE_MASK   0x00001000u
#define AKS_ACL_COMMAND_RANGE_FIELD_SHIFT   13u
#define AKS_ACL_COMMAND_RANGE_FIELD_MASK    0x00002000u
#define AKS_ACL_COMMAND_INDEX_SHIFT         16u
#define AKS_ACL_COMMAND_INDEX_MASK          0xFFFF0000u

#define AKS_ACL_OP_WRITE_ENTRY              1u
#define AKS_ACL_OP_CLEAR_ENTRY              2u
#define AKS_ACL_OP_READ_COUNTERS            3u
#define AKS_ACL_OP_WRITE_RANGE              4u
#define AKS_ACL_OP_SET_DEFAULT              5u

#define AKS_ACL_RANGE_FIELD_SRC_PORT        0u
#define AKS_ACL_RANGE_FIELD_DST_PORT        1u

/* ----------------------------------------------------------------------------
 * Levels and command status
 * ----------------------------------------------------------------------------
 */
#define AKS_ACL_CMD_LEVEL_CMD_SHIFT         0u
#define AKS_ACL_CMD_LEVEL_CMD_MASK          0x00000007u
#define AKS_ACL_CMD_LEVEL_STATUS_SHIFT      8u
#define AKS_ACL_CMD_LEVEL_STATUS_MASK       0x00001F00u
#define AKS_ACL_CMD_LEVEL_SEQ_SHIFT         16u
#define AKS_ACL_CMD_LEVEL_SEQ_MASK          0xFFFF0000u

#define AKS_ACL_STATUS_POP_VALID_SHIFT      31u
#define AKS_ACL_STATUS_POP_VALID_MASK       0x80000000u
#define AKS_ACL_STATUS_POP_CODE_SHIFT       24u
#define AKS_ACL_STATUS_POP_CODE_MASK        0x03000000u
#define AKS_ACL_STATUS_POP_OPCODE_SHIFT     16u
#define AKS_ACL_STATUS_POP_OPCODE_MASK      0x000F0000u
#define AKS_ACL_STATUS_POP_SEQ_SHIFT        0u
#define AKS_ACL_STATUS_POP_SEQ_MASK         0x0000FFFFu

#define AKS_ACL_STATUS_INDEX_SHIFT          0u
#define AKS_ACL_STATUS_INDEX_MASK           0x0000FFFFu

/* Payload words 0 and 1 hold the packet count, words 2 and 3 the byte count,
 * low word first.
 */
#define AKS_ACL_PAYLOAD_PACKETS_LOW         0u
#define AKS_ACL_PAYLOAD_PACKETS_HIGH        1u
#define AKS_ACL_PAYLOAD_BYTES_LOW           2u
#define AKS_ACL_PAYLOAD_BYTES_HIGH          3u

#define AKS_ACL_CODE_OK                     0u
#define AKS_ACL_CODE_BAD_INDEX              1u
#define AKS_ACL_CODE_BAD_OPCODE             2u
#define AKS_ACL_CODE_COUNT                  3u

/* ----------------------------------------------------------------------------
 * Interrupt status and enable
 * ----------------------------------------------------------------------------
 */
#define AKS_ACL_INT_CMD_STATUS_SHIFT        0u
#define AKS_ACL_INT_CMD_STATUS_MASK         0x00000001u
#define AKS_ACL_INT_CMD_ERROR_SHIFT         1u
#define AKS_ACL_INT_CMD_ERROR_MASK          0x00000002u
#define AKS_ACL_INT_CMD_REFUSED_SHIFT       2u
#define AKS_ACL_INT_CMD_REFUSED_MASK        0x00000004u

#endif /* AKS_ACL_REGS_H */

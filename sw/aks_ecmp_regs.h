/* ============================================================================
 * aks_ecmp_regs.h
 * Control port register offsets and fields
 * ============================================================================
 */

#ifndef AKS_ECMP_REGS_H
#define AKS_ECMP_REGS_H

/* ----------------------------------------------------------------------------
 * Register offsets
 * ----------------------------------------------------------------------------
 */
#define AKS_ECMP_REG_ID                         0x000u
#define AKS_ECMP_REG_BUILD                      0x004u
#define AKS_ECMP_REG_SIZE                       0x008u
#define AKS_ECMP_REG_CTRL                       0x010u
#define AKS_ECMP_REG_STATUS                     0x014u
#define AKS_ECMP_REG_UPDATE_WAIT                0x018u
#define AKS_ECMP_REG_CMD_GROUP_BASE             0x020u
#define AKS_ECMP_REG_CMD_GROUP_SIZE             0x024u
#define AKS_ECMP_REG_CMD_BUCKET                 0x028u
#define AKS_ECMP_REG_CMD_CLEAR_MASK(word)       (0x030u + 4u * (unsigned)(word))
#define AKS_ECMP_REG_CMD_HASH_SEED              0x038u
#define AKS_ECMP_REG_CMD_HASH_FIELDS            0x03Cu
#define AKS_ECMP_REG_COMMAND                    0x070u
#define AKS_ECMP_REG_CMD_LEVEL                  0x074u
#define AKS_ECMP_REG_STATUS_POP                 0x078u
#define AKS_ECMP_REG_STATUS_INDEX               0x07Cu
#define AKS_ECMP_REG_STATUS_PAYLOAD(word)       (0x080u + 4u * (unsigned)(word))
#define AKS_ECMP_REG_INT_STATUS                 0x090u
#define AKS_ECMP_REG_INT_ENABLE                 0x094u
#define AKS_ECMP_REG_REQUESTS                   0x100u
#define AKS_ECMP_REG_RESULTS                    0x104u
#define AKS_ECMP_REG_NO_GROUP                   0x108u
#define AKS_ECMP_REG_NO_BUCKET                  0x10Cu
#define AKS_ECMP_REG_BUBBLES                    0x110u
#define AKS_ECMP_REG_CMD_REFUSED                0x114u
#define AKS_ECMP_REG_STATUS_CODE(code)          (0x120u + 4u * (unsigned)(code))

/* ----------------------------------------------------------------------------
 * Sizes
 * ----------------------------------------------------------------------------
 */
#define AKS_ECMP_GROUP_MIN                      64u
#define AKS_ECMP_GROUP_MAX                      4096u
#define AKS_ECMP_BUCKET_MIN                     1024u
#define AKS_ECMP_BUCKET_MAX                     16384u
#define AKS_ECMP_REGION_MAX                     4096u
#define AKS_ECMP_ROW_BUCKETS                    64u
#define AKS_ECMP_CMD_FIFO_DEPTH                 4u
#define AKS_ECMP_STATUS_FIFO_DEPTH              16u
#define AKS_ECMP_RESULT_CREDITS                 16u
#define AKS_ECMP_CLEAR_MASK_WORDS               2u
#define AKS_ECMP_PAYLOAD_WORDS                  2u

/* ----------------------------------------------------------------------------
 * Identification and build size
 * ----------------------------------------------------------------------------
 */
#define AKS_ECMP_ID_VALUE                       0x414B4543u

#define AKS_ECMP_BUILD_VERSION_SHIFT            16u
#define AKS_ECMP_BUILD_VERSION_MASK             0xFFFF0000u
#define AKS_ECMP_BUILD_VERSION_VALUE            0x0101u

#define AKS_ECMP_SIZE_GROUP_COUNT_SHIFT         0u
#define AKS_ECMP_SIZE_GROUP_COUNT_MASK          0x0000FFFFu
#define AKS_ECMP_SIZE_BUCKET_COUNT_SHIFT        16u
#define AKS_ECMP_SIZE_BUCKET_COUNT_MASK         0xFFFF0000u

/* ----------------------------------------------------------------------------
 * Control, status and update wait
 * ----------------------------------------------------------------------------
 */
#define AKS_ECMP_CTRL_ENABLE_SHIFT              0u
#define AKS_ECMP_CTRL_ENABLE_MASK               0x00000001u

#define AKS_ECMP_STATUS_IDLE_SHIFT              0u
#define AKS_ECMP_STATUS_IDLE_MASK               0x00000001u
#define AKS_ECMP_STATUS_READY_SHIFT             1u
#define AKS_ECMP_STATUS_READY_MASK              0x00000002u

#define AKS_ECMP_UPDATE_WAIT_SHIFT              0u
#define AKS_ECMP_UPDATE_WAIT_MASK               0x0000003Fu
#define AKS_ECMP_UPDATE_WAIT_MIN                1u
#define AKS_ECMP_UPDATE_WAIT_MAX                32u
#define AKS_ECMP_UPDATE_WAIT_RESET              16u

/* ----------------------------------------------------------------------------
 * Request format
 * ----------------------------------------------------------------------------
 */
#define AKS_ECMP_REQ_SRC_ADDR_LSB               0u
#define AKS_ECMP_REQ_SRC_ADDR_BITS              32u
#define AKS_ECMP_REQ_DST_ADDR_LSB               32u
#define AKS_ECMP_REQ_DST_ADDR_BITS              32u
#define AKS_ECMP_REQ_SRC_PORT_LSB               64u
#define AKS_ECMP_REQ_SRC_PORT_BITS              16u
#define AKS_ECMP_REQ_DST_PORT_LSB               80u
#define AKS_ECMP_REQ_DST_PORT_BITS              16u
#define AKS_ECMP_REQ_PROTOCOL_LSB               96u
#define AKS_ECMP_REQ_PROTOCOL_BITS              8u
#define AKS_ECMP_REQ_FRAGMENT_BIT               118u

#define AKS_ECMP_REQ_TAG_SHIFT                  0u
#define AKS_ECMP_REQ_TAG_MASK                   0x0000FFFFu
#define AKS_ECMP_REQ_GROUP_SHIFT                16u
#define AKS_ECMP_REQ_GROUP_MASK                 0xFFFF0000u

/* ----------------------------------------------------------------------------
 * Flow hash
 * ----------------------------------------------------------------------------
 */
#define AKS_ECMP_CRC_POLY                       0x1EDC6F41u
#define AKS_ECMP_CRC_POLY_REFLECTED             0x82F63B78u
#define AKS_ECMP_CRC_INIT                       0xFFFFFFFFu
#define AKS_ECMP_CRC_XOR_OUT                    0xFFFFFFFFu
#define AKS_ECMP_CRC_CHECK                      0xE3069283u
#define AKS_ECMP_FLOW_BYTES                     13u
#define AKS_ECMP_MIX_FACTOR                     0x9E3779B1u
#define AKS_ECMP_HASH_SHIFT                     16u
#define AKS_ECMP_SEED_RESET                     0x00000000u

#define AKS_ECMP_FIELD_SRC_ADDR                 0x01u
#define AKS_ECMP_FIELD_DST_ADDR                 0x02u
#define AKS_ECMP_FIELD_SRC_PORT                 0x04u
#define AKS_ECMP_FIELD_DST_PORT                 0x08u
#define AKS_ECMP_FIELD_PROTOCOL                 0x10u
#define AKS_ECMP_FIELD_ALL                      0x1Fu

/* ----------------------------------------------------------------------------
 * Result format
 * ----------------------------------------------------------------------------
 */
#define AKS_ECMP_RES_NEXT_HOP_SHIFT             0u
#define AKS_ECMP_RES_NEXT_HOP_MASK              0x0000000000FFFFFFull
#define AKS_ECMP_RES_BUCKET_SHIFT               24u
#define AKS_ECMP_RES_BUCKET_MASK                0x0000003FFF000000ull
#define AKS_ECMP_RES_STATUS_SHIFT               46u
#define AKS_ECMP_RES_STATUS_MASK                0x0000C00000000000ull
#define AKS_ECMP_RES_TAG_SHIFT                  48u
#define AKS_ECMP_RES_TAG_MASK                   0xFFFF000000000000ull

#define AKS_ECMP_RES_OK                         0u
#define AKS_ECMP_RES_NO_GROUP                   1u
#define AKS_ECMP_RES_NO_BUCKET                  2u

/* ----------------------------------------------------------------------------
 * Command staging
 * ----------------------------------------------------------------------------
 */
#define AKS_ECMP_CMD_GROUP_BASE_SHIFT           0u
#define AKS_ECMP_CMD_GROUP_BASE_MASK            0x0000FFFFu
#define AKS_ECMP_CMD_GROUP_VALID_SHIFT          31u
#define AKS_ECMP_CMD_GROUP_VALID_MASK           0x80000000u

#define AKS_ECMP_CMD_GROUP_SIZE_SHIFT           0u
#define AKS_ECMP_CMD_GROUP_SIZE_MASK            0x0000FFFFu

#define AKS_ECMP_CMD_BUCKET_NEXT_HOP_SHIFT      0u
#define AKS_ECMP_CMD_BUCKET_NEXT_HOP_MASK       0x00FFFFFFu
#define AKS_ECMP_CMD_BUCKET_VALID_SHIFT         31u
#define AKS_ECMP_CMD_BUCKET_VALID_MASK          0x80000000u

#define AKS_ECMP_CMD_HASH_FIELDS_SHIFT          0u
#define AKS_ECMP_CMD_HASH_FIELDS_MASK           0x0000001Fu

/* Mask word 0 bit k clears bucket 64 x row + k, word 1 bit k bucket
 * 64 x row + 32 + k. The status payload of READ_ACTIVITY has the same layout.
 */
#define AKS_ECMP_ROW_OF(bucket)                 ((unsigned)(bucket) >> 6)
#define AKS_ECMP_ROW_BIT(bucket)                ((unsigned)(bucket) & 0x3Fu)

/* ----------------------------------------------------------------------------
 * COMMAND fields and opcodes
 * ----------------------------------------------------------------------------
 */
#define AKS_ECMP_COMMAND_OPCODE_SHIFT           0u
#define AKS_ECMP_COMMAND_OPCODE_MASK            0x0000000Fu
#define AKS_ECMP_COMMAND_CLEAR_SHIFT            8u
#define AKS_ECMP_COMMAND_CLEAR_MASK             0x00000100u
#define AKS_ECMP_COMMAND_INDEX_SHIFT            16u
#define AKS_ECMP_COMMAND_INDEX_MASK             0xFFFF0000u

#define AKS_ECMP_OP_WRITE_GROUP                 1u
#define AKS_ECMP_OP_WRITE_BUCKET                2u
#define AKS_ECMP_OP_WRITE_BUCKET_IF_IDLE        3u
#define AKS_ECMP_OP_READ_ACTIVITY               4u
#define AKS_ECMP_OP_SET_HASH                    5u

/* ----------------------------------------------------------------------------
 * Levels and command status
 * ----------------------------------------------------------------------------
 */
#define AKS_ECMP_CMD_LEVEL_CMD_SHIFT            0u
#define AKS_ECMP_CMD_LEVEL_CMD_MASK             0x000000FFu
#define AKS_ECMP_CMD_LEVEL_STATUS_SHIFT         8u
#define AKS_ECMP_CMD_LEVEL_STATUS_MASK          0x0000FF00u
#define AKS_ECMP_CMD_LEVEL_SEQ_SHIFT            16u
#define AKS_ECMP_CMD_LEVEL_SEQ_MASK             0xFFFF0000u

#define AKS_ECMP_STATUS_POP_VALID_SHIFT         31u
#define AKS_ECMP_STATUS_POP_VALID_MASK          0x80000000u
#define AKS_ECMP_STATUS_POP_CODE_SHIFT          24u
#define AKS_ECMP_STATUS_POP_CODE_MASK           0x07000000u
#define AKS_ECMP_STATUS_POP_OPCODE_SHIFT        16u
#define AKS_ECMP_STATUS_POP_OPCODE_MASK         0x000F0000u
#define AKS_ECMP_STATUS_POP_SEQ_SHIFT           0u
#define AKS_ECMP_STATUS_POP_SEQ_MASK            0x0000FFFFu

#define AKS_ECMP_STATUS_INDEX_SHIFT             0u
#define AKS_ECMP_STATUS_INDEX_MASK              0x0000FFFFu

#define AKS_ECMP_PAYLOAD_LOW                    0u
#define AKS_ECMP_PAYLOAD_HIGH                   1u

#define AKS_ECMP_CODE_OK                        0u
#define AKS_ECMP_CODE_ACTIVE                    1u
#define AKS_ECMP_CODE_BAD_INDEX                 2u
#define AKS_ECMP_CODE_BAD_RANGE                 3u
#define AKS_ECMP_CODE_BAD_OPCODE                4u
#define AKS_ECMP_CODE_COUNT                     5u

/* ----------------------------------------------------------------------------
 * Interrupt status and enable
 * ----------------------------------------------------------------------------
 */
#define AKS_ECMP_INT_CMD_STATUS_SHIFT           0u
#define AKS_ECMP_INT_CMD_STATUS_MASK            0x00000001u
#define AKS_ECMP_INT_CMD_ERROR_SHIFT            1u
#define AKS_ECMP_INT_CMD_ERROR_MASK             0x00000002u
#define AKS_ECMP_INT_CMD_REFUSED_SHIFT          2u
#define AKS_ECMP_INT_CMD_REFUSED_MASK           0x00000004u

#endif /* AKS_ECMP_REGS_H */

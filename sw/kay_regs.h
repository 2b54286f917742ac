// ============================================================================
// kay_regs.h
// Register map of the Kayes-INR control port
// ============================================================================

#ifndef KAY_REGS_H
#define KAY_REGS_H

// ----------------------------------------------------------------------------
// Identification
// ----------------------------------------------------------------------------

#define KAY_ID_VALUE                   0x4B415931u
#define KAY_VERSION_VALUE              0x00000104u
#define KAY_GROUPS                     256u

// ----------------------------------------------------------------------------
// General registers (byte addresses)
// ----------------------------------------------------------------------------

#define KAY_REG_ID                     0x0000u
#define KAY_REG_BUILD                  0x0004u
#define KAY_REG_STATUS                 0x0008u
#define KAY_REG_VERSION                0x000Cu
#define KAY_REG_INT_STATUS             0x0010u
#define KAY_REG_INT_ENABLE             0x0014u
#define KAY_REG_CMD                    0x0018u
#define KAY_REG_CMD_STATUS             0x001Cu
#define KAY_REG_GROUP_SEL              0x0020u
#define KAY_REG_GROUP_STATE            0x0024u
#define KAY_REG_COUNTER_CLR            0x0028u
#define KAY_REG_ECC_CORR               0x0030u
#define KAY_REG_ECC_UNCORR             0x0034u
#define KAY_REG_ERR_INFO               0x0040u
#define KAY_REG_ERR_CHUNK              0x0044u
#define KAY_REG_ERR_CLR                0x0048u
#define KAY_REG_GROUP_REC              0x0050u
#define KAY_REG_GROUP_DONE             0x0054u
#define KAY_REG_GROUP_ABRT             0x0058u
#define KAY_REG_GROUP_LINK             0x005Cu
#define KAY_REG_GROUP_TOGGLES          0x0060u

// ----------------------------------------------------------------------------
// Staging registers
// ----------------------------------------------------------------------------

#define KAY_REG_MEMBER_LO              0x0100u
#define KAY_REG_MEMBER_HI              0x0104u
#define KAY_REG_CHILD_LO               0x0108u
#define KAY_REG_CHILD_HI               0x010Cu
#define KAY_REG_CFG0                   0x0110u
#define KAY_REG_CFG1                   0x0114u
#define KAY_REG_TIMEOUT                0x0118u
#define KAY_REG_PTIMEOUT               0x011Cu
#define KAY_REG_BASE_CHUNK             0x0120u
#define KAY_REG_RETRY                  0x0124u
#define KAY_REG_CFG2                   0x0128u
#define KAY_REG_ALT_PORTS              0x012Cu
#define KAY_REG_PORT_MASK              0x0140u

#define KAY_REG_PORT_MASK_LO(p)        (KAY_REG_PORT_MASK + 8u * (p))
#define KAY_REG_PORT_MASK_HI(p)        (KAY_REG_PORT_MASK + 8u * (p) + 4u)

// ----------------------------------------------------------------------------
// Counters
// ----------------------------------------------------------------------------

#define KAY_REG_PORT_CNT               0x1000u
#define KAY_REG_PORT_CNT2              0x1200u
#define KAY_REG_GROUP_CNT              0x2000u

#define KAY_REG_PORT_CNT_AT(p, c)      (KAY_REG_PORT_CNT + 0x40u * (p) + 4u * (c))
#define KAY_REG_PORT_CNT2_AT(p, c)     (KAY_REG_PORT_CNT2 + 0x40u * (p) + 4u * (c))
#define KAY_REG_GROUP_CNT_AT(g, c)     (KAY_REG_GROUP_CNT + 0x20u * (g) + 4u * (c))

#define KAY_CNT_ACCEPTED               0u
#define KAY_CNT_ERRORED                1u
#define KAY_CNT_LENGTH                 2u
#define KAY_CNT_KEEP                   3u
#define KAY_CNT_PROTOCOL               4u
#define KAY_CNT_UNKNOWN                5u
#define KAY_CNT_RANK                   6u
#define KAY_CNT_FORMAT                 7u
#define KAY_CNT_DUPLICATE              8u
#define KAY_CNT_LATE                   9u
#define KAY_CNT_BUSY                   10u
#define KAY_CNT_DRAINING               11u
#define KAY_CNT_ABORT_SENT             12u
#define KAY_CNT_RESULT_SENT            13u
#define KAY_CNT_NACK_SENT              14u
#define KAY_CNT_ECC_FLAGGED            15u
#define KAY_PORT_COUNTERS              16u

// Second per-port set, counters 6 to 15 read as zero
#define KAY_CNT2_PARTIAL_SENT          0u
#define KAY_CNT2_ACK_SENT              1u
#define KAY_CNT2_STATUS_SENT           2u
#define KAY_CNT2_REPLAY_SENT           3u
#define KAY_CNT2_PARENT_NACK           4u
#define KAY_CNT2_UPLINK_LEFT           5u
#define KAY_PORT_COUNTERS2             6u

// Per-group counters
#define KAY_GCNT_ACCEPTED              0u
#define KAY_GCNT_FAULT                 1u
#define KAY_GCNT_REDUNDANT             2u
#define KAY_GCNT_NACKED                3u
#define KAY_GCNT_COMPLETED             4u
#define KAY_GCNT_ABORTED               5u
#define KAY_GCNT_SATURATED             6u
#define KAY_GCNT_TREE_ERROR            7u
#define KAY_GROUP_COUNTERS             8u

// ----------------------------------------------------------------------------
// BUILD fields
// ----------------------------------------------------------------------------

#define KAY_BUILD_PORTS_SHIFT          0u
#define KAY_BUILD_PORTS_MASK           0x0000000Fu
#define KAY_BUILD_LANES_SHIFT          8u
#define KAY_BUILD_LANES_MASK           0x0000FF00u
#define KAY_BUILD_SLOTS_SHIFT          16u
#define KAY_BUILD_SLOTS_MASK           0x00FF0000u
#define KAY_BUILD_MEMBERS_SHIFT        24u
#define KAY_BUILD_MEMBERS_MASK         0xFF000000u

// ----------------------------------------------------------------------------
// STATUS fields
// ----------------------------------------------------------------------------

#define KAY_STATUS_READY               0x00000001u

// ----------------------------------------------------------------------------
// Interrupt causes (INT_STATUS and INT_ENABLE)
// ----------------------------------------------------------------------------

#define KAY_INT_GROUP_FREED            0x00000001u
#define KAY_INT_CMD_REFUSED            0x00000002u
#define KAY_INT_ECC_CORR               0x00000004u
#define KAY_INT_ECC_UNCORR             0x00000008u
#define KAY_INT_FIRST_ERROR            0x00000010u
#define KAY_INT_TREE_ERROR             0x00000020u
#define KAY_INT_LINK_TOGGLE            0x00000040u

// ----------------------------------------------------------------------------
// CMD and CMD_STATUS fields
// ----------------------------------------------------------------------------

#define KAY_CMD_GROUP_SHIFT            0u
#define KAY_CMD_GROUP_MASK             0x000000FFu
#define KAY_CMD_CODE_SHIFT             28u
#define KAY_CMD_CODE_MASK              0xF0000000u

#define KAY_CMD_LOAD                   1u
#define KAY_CMD_READ                   2u
#define KAY_CMD_TEARDOWN               3u
#define KAY_CMD_LINK                   4u

// LINK names the uplink to make current, 0 the parent port and 1 the second
#define KAY_CMD_LINK_VALUE_SHIFT       8u
#define KAY_CMD_LINK_VALUE_MASK        0x00000100u

#define KAY_CMD_WORD(code, group)      ((((code) << KAY_CMD_CODE_SHIFT) & KAY_CMD_CODE_MASK) | \
                                        ((group) & KAY_CMD_GROUP_MASK))

#define KAY_CMD_STATUS_BUSY            0x00000001u
#define KAY_CMD_STATUS_REFUSED         0x00000002u
#define KAY_CMD_STATUS_DONE            0x00000004u

// ----------------------------------------------------------------------------
// GROUP_SEL and GROUP_STATE fields
// ----------------------------------------------------------------------------

#define KAY_GROUP_SEL_MASK             0x000000FFu

#define KAY_GROUP_STATE_STATUS_SHIFT   0u
#define KAY_GROUP_STATE_STATUS_MASK    0x00000003u
#define KAY_GROUP_STATE_GEN_SHIFT      8u
#define KAY_GROUP_STATE_GEN_MASK       0x0000FF00u

#define KAY_GSTAT_FREE                 0u
#define KAY_GSTAT_ACTIVE               1u
#define KAY_GSTAT_DRAINING             2u

// ----------------------------------------------------------------------------
// GROUP_LINK fields
// ----------------------------------------------------------------------------

#define KAY_GROUP_LINK_CURRENT         0x00000001u
#define KAY_GROUP_LINK_GEN_SHIFT       2u
#define KAY_GROUP_LINK_GEN_MASK        0x0000000Cu
#define KAY_GROUP_LINK_PORT_BITS_SHIFT 8u
#define KAY_GROUP_LINK_PORT_BITS_MASK  0x0000FF00u
#define KAY_GROUP_LINK_PORT_BIT(p)     (1u << (KAY_GROUP_LINK_PORT_BITS_SHIFT + (p)))

// ----------------------------------------------------------------------------
// COUNTER_CLR fields
// ----------------------------------------------------------------------------

#define KAY_COUNTER_CLR_ALL            0x00000001u

// ----------------------------------------------------------------------------
// CFG0 fields
// ----------------------------------------------------------------------------

#define KAY_CFG0_ROLE_SHIFT            0u
#define KAY_CFG0_ROLE_MASK             0x00000003u
#define KAY_CFG0_IN_FMT_SHIFT          2u
#define KAY_CFG0_IN_FMT_MASK           0x0000000Cu
#define KAY_CFG0_OUT_FMT_SHIFT         4u
#define KAY_CFG0_OUT_FMT_MASK          0x00000030u
#define KAY_CFG0_SAT_POLICY_SHIFT      6u
#define KAY_CFG0_SAT_POLICY_MASK       0x00000040u
#define KAY_CFG0_IN_SCALE_SHIFT        8u
#define KAY_CFG0_IN_SCALE_MASK         0x00007F00u
#define KAY_CFG0_OUT_SCALE_SHIFT       16u
#define KAY_CFG0_OUT_SCALE_MASK        0x007F0000u
#define KAY_CFG0_QUOTA_SHIFT           24u
#define KAY_CFG0_QUOTA_MASK            0x7F000000u

#define KAY_ROLE_ROOT                  0u
#define KAY_ROLE_INTER                 1u
#define KAY_ROLE_LEAF                  2u

#define KAY_FMT_E4M3                   0u
#define KAY_FMT_E5M2                   1u
#define KAY_FMT_FP32                   2u
#define KAY_FMT_BF16                   3u
#define KAY_FMT_FP16                   4u
#define KAY_FMT_MX_E4M3                5u
#define KAY_FMT_MX_E5M2                6u

// Bits 1:0 of a format code go to CFG0, bit 2 to CFG2
#define KAY_FMT_LOW_MASK               0x00000003u
#define KAY_FMT_HIGH_SHIFT             2u

#define KAY_SAT_CLAMP                  0u
#define KAY_SAT_NONE                   1u

// ----------------------------------------------------------------------------
// CFG2 fields
// ----------------------------------------------------------------------------

#define KAY_CFG2_REDUCE_SHIFT          0u
#define KAY_CFG2_REDUCE_MASK           0x00000003u
#define KAY_CFG2_IN_FMT_HIGH_SHIFT     4u
#define KAY_CFG2_IN_FMT_HIGH_MASK      0x00000010u
#define KAY_CFG2_OUT_FMT_HIGH_SHIFT    5u
#define KAY_CFG2_OUT_FMT_HIGH_MASK     0x00000020u
// LOAD takes the exact flag only with E5M2 input, the sum operator and a quota of 2 or more
#define KAY_CFG2_EXACT_SHIFT           6u
#define KAY_CFG2_EXACT_MASK            0x00000040u
// LOAD takes reduce-scatter and all-gather only for a root without children
// whose members are ranks 0 to N - 1, and all-gather only with the sum operator
#define KAY_CFG2_COLL_SHIFT            8u
#define KAY_CFG2_COLL_MASK             0x00000300u

#define KAY_REDUCE_SUM                 0u
#define KAY_REDUCE_MIN                 1u
#define KAY_REDUCE_MAX                 2u

#define KAY_COLL_ALLREDUCE             0u
#define KAY_COLL_SCATTER               1u
#define KAY_COLL_GATHER                2u

// ----------------------------------------------------------------------------
// CFG1 fields (bits 23:0 are ignored for a root)
// ----------------------------------------------------------------------------

#define KAY_CFG1_PARENT_PORT_SHIFT     0u
#define KAY_CFG1_PARENT_PORT_MASK      0x00000007u
#define KAY_CFG1_PARENT2_SHIFT         4u
#define KAY_CFG1_PARENT2_MASK          0x00000070u
#define KAY_CFG1_PARENT2_EN            0x00000080u
#define KAY_CFG1_UPLINK_RANK_SHIFT     8u
#define KAY_CFG1_UPLINK_RANK_MASK      0x00003F00u
#define KAY_CFG1_UPLINK_GROUP_SHIFT    16u
#define KAY_CFG1_UPLINK_GROUP_MASK     0x00FF0000u
#define KAY_CFG1_EPOCH_SHIFT           24u
#define KAY_CFG1_EPOCH_MASK            0xFF000000u

// ----------------------------------------------------------------------------
// ALT_PORTS fields, the second port of port p and its enable
// ----------------------------------------------------------------------------

#define KAY_ALT_PORT_SHIFT(p)          (4u * (p))
#define KAY_ALT_PORT_MASK(p)           (0x7u << KAY_ALT_PORT_SHIFT(p))
#define KAY_ALT_EN(p)                  (0x8u << KAY_ALT_PORT_SHIFT(p))

// ----------------------------------------------------------------------------
// TIMEOUT, PTIMEOUT, BASE_CHUNK and RETRY fields
// ----------------------------------------------------------------------------

#define KAY_TIMEOUT_MASK               0x00FFFFFFu
#define KAY_PTIMEOUT_MASK              0x00FFFFFFu
#define KAY_PTIMEOUT_RETRIES_SHIFT     24u
#define KAY_PTIMEOUT_RETRIES_MASK      0x0F000000u
#define KAY_BASE_CHUNK_MASK            0x0000FFFFu
#define KAY_RETRY_DELAY_MASK           0x0000FFFFu

// ----------------------------------------------------------------------------
// First-error capture (ERR_INFO, ERR_CHUNK and ERR_CLR)
// ----------------------------------------------------------------------------

#define KAY_ERR_REASON_SHIFT           0u
#define KAY_ERR_REASON_MASK            0x0000000Fu
#define KAY_ERR_KIND_SHIFT             4u
#define KAY_ERR_KIND_MASK              0x00000030u
#define KAY_ERR_MORE                   0x00000040u
#define KAY_ERR_VALID                  0x00000080u
#define KAY_ERR_PORT_SHIFT             8u
#define KAY_ERR_PORT_MASK              0x00000700u
#define KAY_ERR_GROUP_SHIFT            16u
#define KAY_ERR_GROUP_MASK             0x00FF0000u
#define KAY_ERR_RANK_SHIFT             24u
#define KAY_ERR_RANK_MASK              0xFF000000u
#define KAY_ERR_CHUNK_MASK             0x0000FFFFu

#define KAY_ERR_KIND_DROP              0u
#define KAY_ERR_KIND_UNCORR            1u
#define KAY_ERR_KIND_TREE              2u

#define KAY_ERR_CLR_ALL                0x00000001u

// Decision outcomes as captured in ERR_INFO
#define KAY_OUTCOME_ACCEPTED           0u
#define KAY_OUTCOME_REPLAY             12u
#define KAY_OUTCOME_REACK              13u
#define KAY_OUTCOME_PARENT_NACK        14u

// ----------------------------------------------------------------------------
// Completion record (GROUP_REC, GROUP_DONE and GROUP_ABRT)
// ----------------------------------------------------------------------------

#define KAY_REC_SATURATED              0x00000001u
#define KAY_REC_ECC_ERROR              0x00000002u
#define KAY_REC_ABORTED                0x00000004u
#define KAY_REC_TREE_ERROR             0x00000008u
#define KAY_REC_RANGE                  0x00000010u

// ----------------------------------------------------------------------------
// Header flags of result, NACK and status packets
// ----------------------------------------------------------------------------

#define KAY_FLAG_SATURATED             0x01u
#define KAY_FLAG_ECC_ERROR             0x02u
#define KAY_FLAG_ALL_CHUNKS            0x04u
#define KAY_FLAG_ABORTED               0x08u
#define KAY_FLAG_TREE_ERROR            0x10u
#define KAY_FLAG_RANGE                 0x20u

// ----------------------------------------------------------------------------
// Collective of every packet, header bits 79:78 (bits 7:6 of header byte 9)
// ----------------------------------------------------------------------------

#define KAY_HDR_COLL_BYTE              9u
#define KAY_HDR_COLL_SHIFT             6u
#define KAY_HDR_COLL_MASK              0xC0u

#endif

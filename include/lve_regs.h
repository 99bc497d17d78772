#ifndef LVE_REGS_H
#define LVE_REGS_H

/* IDENTITY */
#define LVE_ID                        0x000u
#define LVE_ID_VALUE                  0x4C564530u
#define LVE_VERSION                   0x004u
#define LVE_VERSION_VALUE             0x00010601u

#define LVE_CONFIG                    0x008u
#define LVE_CONFIG_PORTS_SHIFT        0u
#define LVE_CONFIG_PORTS_MASK         0x0000000Fu
#define LVE_CONFIG_PIPELINES_SHIFT    4u
#define LVE_CONFIG_PIPELINES_MASK     0x000000F0u
#define LVE_CONFIG_ROLE_ONU           (1u << 8)
#define LVE_CONFIG_BEAT_BYTES_SHIFT   10u
#define LVE_CONFIG_BEAT_BYTES_MASK    0x00007C00u
#define LVE_CONFIG_MASKED             (1u << 15)

/* STATUS */
#define LVE_STATUS                    0x00Cu
#define LVE_STATUS_READY              (1u << 0)
#define LVE_STATUS_SELFTEST_DONE      (1u << 1)
#define LVE_STATUS_SELFTEST_FAILED    (1u << 2)
#define LVE_STATUS_CMD_BUSY           (1u << 3)
#define LVE_STATUS_ZEROIZING          (1u << 4)
#define LVE_STATUS_SEEDED             (1u << 5)

/* FRAMING AND POLICY */
#define LVE_FRAME_LEN_DS              0x010u
#define LVE_FRAME_LEN_US              0x014u
#define LVE_FRAME_LEN_MASK            0x0007FFF8u
#define LVE_FRAME_LEN_MIN             8u
#define LVE_FRAME_LEN_MAX             524280u
#define LVE_FRAME_LEN_RESET           524280u

#define LVE_GRACE                     0x018u
#define LVE_GRACE_MASK                0x000000FFu
#define LVE_GRACE_RESET               1u

#define LVE_RX_POLICY                 0x01Cu
#define LVE_RX_POLICY_MASK            0x000000FEu
#define LVE_RX_POLICY_DROP(cls)       (1u << (cls))

/* INTERRUPTS */
#define LVE_IRQ_STATUS                0x020u
#define LVE_IRQ_ENABLE                0x024u
#define LVE_IRQ_CLASS(cls)            (1u << (cls))
#define LVE_IRQ_CLASS_MASK            0x00000FFEu
#define LVE_IRQ_SELFTEST_FAILED       (1u << 12)
#define LVE_IRQ_CMD_DONE              (1u << 13)
#define LVE_IRQ_ECC_CORRECTED         (1u << 14)
#define LVE_IRQ_ECC_POISONED          (1u << 15)
#define LVE_IRQ_MIC_MISMATCH          (1u << 16)
#define LVE_IRQ_MASK                  0x0001FFFEu

/* COMMANDS */
#define LVE_CMD                       0x030u
#define LVE_CMD_OPCODE_SHIFT          0u
#define LVE_CMD_OPCODE_MASK           0x0000000Fu
#define LVE_CMD_PORT_SHIFT            8u
#define LVE_CMD_PORT_MASK             0x00000700u

#define LVE_CMD_STATUS                0x034u
#define LVE_CMD_STATUS_BUSY           (1u << 0)
#define LVE_CMD_STATUS_DONE           (1u << 1)
#define LVE_CMD_STATUS_RESULT_SHIFT   8u
#define LVE_CMD_STATUS_RESULT_MASK    0x00001F00u

#define LVE_CMD_PORT_ID               0x038u
#define LVE_CMD_PORT_ID_MASK          0x0000FFFFu

#define LVE_CMD_ENTRY                 0x03Cu
#define LVE_CMD_ENTRY_ONU_SHIFT       0u
#define LVE_CMD_ENTRY_ONU_MASK        0x0000007Fu
#define LVE_CMD_ENTRY_BCAST           (1u << 8)
#define LVE_CMD_ENTRY_ENCRYPT         (1u << 9)
#define LVE_CMD_ENTRY_SLOT_SHIFT      12u
#define LVE_CMD_ENTRY_SLOT_MASK       0x00001000u

#define LVE_CMD_FRAME_LO              0x040u
#define LVE_CMD_FRAME_HI              0x044u
#define LVE_CMD_FRAME_HI_MASK         0x0000FFFFu

#define LVE_CMD_READ                  0x048u
#define LVE_CMD_READ_ONU_SHIFT        0u
#define LVE_CMD_READ_ONU_MASK         0x0000007Fu
#define LVE_CMD_READ_BCAST            (1u << 8)
#define LVE_CMD_READ_ENCRYPT          (1u << 9)
#define LVE_CMD_READ_VALID            (1u << 10)
#define LVE_CMD_READ_WAY_SHIFT        16u
#define LVE_CMD_READ_WAY_MASK         0x00030000u
#define LVE_CMD_READ_STASH            (1u << 18)
#define LVE_CMD_READ_ROW_SHIFT        24u
#define LVE_CMD_READ_ROW_MASK         0xFF000000u

/* KEYS */
#define LVE_KEY(n)                    (0x050u + 4u * (n))
#define LVE_KEY_WORDS                 4u
#define LVE_KEY_PPROT_PRIVILEGED      0x1u
#define LVE_KEY_PPROT_NONSECURE       0x2u

/* Secure privileged access: PPROT[0] set and PPROT[1] clear. It is needed for the
   MC argument registers, MIC0, MIC1, the message buffer, KEY and SEED writes and CMD
   writes of opcodes 5 to 11. */
#define LVE_PPROT_SECURE_PRIVILEGED   LVE_KEY_PPROT_PRIVILEGED

/* SNAPSHOT */
#define LVE_SNAP                      0x060u
#define LVE_SNAP_CYCLES_LO            0x064u
#define LVE_SNAP_CYCLES_HI            0x068u
#define LVE_PIPE_LO(i)                (0x070u + 8u * (i))
#define LVE_PIPE_HI(i)                (0x074u + 8u * (i))
#define LVE_HI16_MASK                 0x0000FFFFu

/* STATISTICS */
#define LVE_CNT_SEL                   0x0A0u
#define LVE_CNT_SEL_CLASS_SHIFT       0u
#define LVE_CNT_SEL_CLASS_MASK        0x0000000Fu
#define LVE_CNT_SEL_PD_SHIFT          4u
#define LVE_CNT_SEL_PD_MASK           0x000000F0u
#define LVE_CNT_FRAGS_LO              0x0A4u
#define LVE_CNT_FRAGS_HI              0x0A8u
#define LVE_CNT_BYTES_LO              0x0ACu
#define LVE_CNT_BYTES_HI              0x0B0u

#define LVE_PD(port, dir)             (2u * (port) + (dir))
#define LVE_DIR_DS                    0u
#define LVE_DIR_US                    1u

/* KEY STORE PROTECTION */
#define LVE_ECC_CTRL                  0x0C0u
#define LVE_ECC_CTRL_ENABLE           (1u << 0)
#define LVE_ECC_CTRL_INTERVAL_SHIFT   16u
#define LVE_ECC_CTRL_INTERVAL_MASK    0xFFFF0000u
#define LVE_ECC_CTRL_INTERVAL_RESET   1024u
#define LVE_ECC_CTRL_RESET            0x04000001u

#define LVE_ECC_INJECT                0x0C4u
#define LVE_ECC_INJECT_POS_A_SHIFT    0u
#define LVE_ECC_INJECT_POS_A_MASK     0x000000FFu
#define LVE_ECC_INJECT_POS_B_SHIFT    8u
#define LVE_ECC_INJECT_POS_B_MASK     0x0000FF00u
#define LVE_ECC_INJECT_FLIP_A         (1u << 16)
#define LVE_ECC_INJECT_FLIP_B         (1u << 17)
#define LVE_ECC_INJECT_PORT_SHIFT     24u
#define LVE_ECC_INJECT_PORT_MASK      0x07000000u
#define LVE_ECC_INJECT_SESSION        (1u << 28)
#define LVE_ECC_INJECT_ARMED          (1u << 31)

#define LVE_ECC_STRIDE                16u
#define LVE_ECC_CORR(p)               (0x100u + LVE_ECC_STRIDE * (p))
#define LVE_ECC_UNCORR(p)             (0x104u + LVE_ECC_STRIDE * (p))
#define LVE_ECC_LAST(p)               (0x108u + LVE_ECC_STRIDE * (p))
#define LVE_SCRUB_PASSES(p)           (0x10Cu + LVE_ECC_STRIDE * (p))
#define LVE_ECC_COUNT_MAX             0xFFFFFFFFu

#define LVE_ECC_LAST_ROW_SHIFT        0u
#define LVE_ECC_LAST_ROW_MASK         0x000001FFu
#define LVE_ECC_LAST_HALVES_SHIFT     9u
#define LVE_ECC_LAST_HALVES_MASK      0x00000600u
#define LVE_ECC_LAST_HALF0            (1u << 9)
#define LVE_ECC_LAST_HALF1            (1u << 10)
#define LVE_ECC_LAST_UNCORRECTABLE    (1u << 12)
#define LVE_ECC_LAST_SOURCE_SHIFT     13u
#define LVE_ECC_LAST_SOURCE_MASK      0x00006000u
#define LVE_ECC_LAST_RECORDED         (1u << 31)

#define LVE_ECC_SRC_FRAGMENT          0u
#define LVE_ECC_SRC_SCRUB             1u
#define LVE_ECC_SRC_REPAIR            2u

/* Stored rows: ONU n slot s is row 2n + s, broadcast slot s is row 256 + s. A row holds
   positions 0 to 143, the even ones in half 0 and the odd ones in half 1. */
#define LVE_ECC_ROWS                  258u
#define LVE_ECC_BCAST_ROW             256u
#define LVE_ECC_ROW(onu, slot)        (2u * (onu) + (slot))
#define LVE_ECC_POSITIONS             144u

/* KEY DERIVATION AND MESSAGE INTEGRITY */
#define LVE_MC_TARGET                 0x180u
#define LVE_MC_TARGET_PORT_SHIFT      0u
#define LVE_MC_TARGET_PORT_MASK       0x00000007u
#define LVE_MC_TARGET_ONU_SHIFT       8u
#define LVE_MC_TARGET_ONU_MASK        0x00007F00u
#define LVE_MC_TARGET_BCAST           (1u << 15)
#define LVE_MC_TARGET_SLOT_SHIFT      16u
#define LVE_MC_TARGET_SLOT_MASK       0x00010000u

#define LVE_MC_MSG                    0x184u
#define LVE_MC_MSG_LENGTH_SHIFT       0u
#define LVE_MC_MSG_LENGTH_MASK        0x00000FFFu
#define LVE_MC_MSG_LENGTH_MAX         2048u
#define LVE_MC_MSG_DIR_SHIFT          16u
#define LVE_MC_MSG_DIR_MASK           0x00010000u
#define LVE_MC_MSG_MIC8               (1u << 20)

/* MC_CTX0[31:24] is the label's place, reads 0 and ignores writes. */
#define LVE_MC_CTX(n)                 (0x188u + 4u * (n))
#define LVE_MC_CTX_WORDS              4u
#define LVE_MC_CTX0_MASK              0x00FFFFFFu
#define LVE_MC_LABEL_DATA_KEY         0x01u
#define LVE_MC_LABEL_MIC_KEY          0x02u

#define LVE_MIC0                      0x198u
#define LVE_MIC1                      0x19Cu

#define LVE_MC_RESULT                 0x1A0u
#define LVE_MC_RESULT_SHIFT           0u
#define LVE_MC_RESULT_MASK            0x0000001Fu
#define LVE_MC_RESULT_RECORDED        (1u << 8)

#define LVE_MIC_FAILS                 0x1A4u
#define LVE_SK_CORR                   0x1A8u
#define LVE_SK_UNCORR                 0x1ACu

#define LVE_SK_LAST                   0x1B0u
#define LVE_SK_LAST_ROW_SHIFT         0u
#define LVE_SK_LAST_ROW_MASK          0x000003FFu
#define LVE_SK_LAST_HALVES_SHIFT      10u
#define LVE_SK_LAST_HALVES_MASK       0x00000C00u
#define LVE_SK_LAST_HALF0             (1u << 10)
#define LVE_SK_LAST_HALF1             (1u << 11)
#define LVE_SK_LAST_UNCORRECTABLE     (1u << 12)
#define LVE_SK_LAST_SOURCE_SHIFT      13u
#define LVE_SK_LAST_SOURCE_MASK       0x00002000u
#define LVE_SK_LAST_RECORDED          (1u << 31)

#define LVE_SK_SRC_COMMAND            0u
#define LVE_SK_SRC_SCRUB              1u

#define LVE_SK_PASSES                 0x1B4u

/* Session-key row of a context: port * ONUs + ONU. */
#define LVE_SK_ROW(port, onus, onu)   ((port) * (onus) + (onu))

/* Message buffer: byte 4w in [31:24] of word w. */
#define LVE_MSG(w)                    (0x800u + 4u * (w))
#define LVE_MSG_WORDS                 512u
#define LVE_MSG_BYTES                 2048u

/* MASKING */
/* Seed byte 4n in [31:24] of SEEDn. A SEED3 write takes the seed once SEED0 to SEED2 have
   been written since the last take, and is refused otherwise. Masked builds only. */
#define LVE_SEED(n)                   (0x1B8u + 4u * (n))
#define LVE_SEED_WORDS                4u

/* OPCODES */
#define LVE_OP_INSERT                 1u
#define LVE_OP_DELETE                 2u
#define LVE_OP_MODIFY                 3u
#define LVE_OP_READ                   4u
#define LVE_OP_KEY_LOAD               5u
#define LVE_OP_ANNOUNCE               6u
#define LVE_OP_ZEROIZE                7u
#define LVE_OP_SK_LOAD                8u
#define LVE_OP_DERIVE                 9u
#define LVE_OP_MIC_GEN                10u
#define LVE_OP_MIC_CHECK              11u

/* RESULTS */
#define LVE_RES_OK                    0u
#define LVE_RES_FULL                  1u
#define LVE_RES_DUPLICATE             2u
#define LVE_RES_MISSING               3u
#define LVE_RES_IN_USE                4u
#define LVE_RES_PENDING               5u
#define LVE_RES_KEY_GRACE             6u
#define LVE_RES_ZEROIZING             7u
#define LVE_RES_PAST                  8u
#define LVE_RES_ACTIVE                9u
#define LVE_RES_EMPTY                 10u
#define LVE_RES_STALE                 11u
#define LVE_RES_HALF                  12u
#define LVE_RES_SWITCH_GRACE          13u
#define LVE_RES_BAD_ARGUMENT          14u
#define LVE_RES_NO_SESSION            15u
#define LVE_RES_SK_UNCORR             16u
#define LVE_RES_MIC_MISMATCH          17u
#define LVE_RES_ABORTED               18u
#define LVE_RES_NOT_SEEDED            19u

/* ERROR CLASSES */
#define LVE_CLASS_NONE                0u
#define LVE_CLASS_HEADER              1u
#define LVE_CLASS_DESCRIPTOR          2u
#define LVE_CLASS_FRAME               3u
#define LVE_CLASS_BURST               4u
#define LVE_CLASS_PORT_ID             5u
#define LVE_CLASS_KEY                 6u
#define LVE_CLASS_REUSE               7u
#define LVE_CLASS_LENGTH              8u
#define LVE_CLASS_CONTRACT            9u
#define LVE_CLASS_DEADLINE            10u
#define LVE_CLASS_INIT                11u
#define LVE_CLASSES                   12u

#endif

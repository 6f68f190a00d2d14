#ifndef GR_REGS_H
#define GR_REGS_H

/* IDENTIFICATION AND STATUS */
#define GR_ID                       0x0000u
#define GR_ID_VALUE                 0x47525452u

#define GR_BUILD                    0x0004u
#define GR_BUILD_PORTS_SHIFT        0
#define GR_BUILD_PORTS_MASK         0x000000FFu
#define GR_BUILD_CLASSES_SHIFT      8
#define GR_BUILD_CLASSES_MASK       0x00000F00u
#define GR_BUILD_VCS_SHIFT          12
#define GR_BUILD_VCS_MASK           0x0000F000u
#define GR_BUILD_BEAT_BITS_SHIFT    16
#define GR_BUILD_BEAT_BITS_MASK     0xFFFF0000u

#define GR_STATUS                   0x0008u
#define GR_STATUS_INIT_DONE_SHIFT   0
#define GR_STATUS_INIT_DONE_MASK    0x00000001u
#define GR_STATUS_ACTIVE_BANK_SHIFT 1
#define GR_STATUS_ACTIVE_BANK_MASK  0x00000002u
#define GR_STATUS_SWAP_BUSY_SHIFT   2
#define GR_STATUS_SWAP_BUSY_MASK    0x00000004u

/* CONTROL */
#define GR_CTRL                     0x000Cu
#define GR_CTRL_ITERATIONS_SHIFT    0
#define GR_CTRL_ITERATIONS_MASK     0x00000003u
#define GR_CTRL_RESET               0x00000001u

#define GR_IDENTITY                 0x0010u
#define GR_IDENTITY_GROUP_SHIFT     0
#define GR_IDENTITY_GROUP_MASK      0x000000FFu
#define GR_IDENTITY_SWITCH_SHIFT    8
#define GR_IDENTITY_SWITCH_MASK     0x00003F00u

#define GR_SWAP                     0x0014u
#define GR_SWAP_GO_SHIFT            0
#define GR_SWAP_GO_MASK             0x00000001u

#define GR_CLASS_STRICT             0x0018u
#define GR_CLASS_STRICT_SHIFT       0
#define GR_CLASS_STRICT_MASK        0x0000000Fu
#define GR_CLASS_STRICT_RESET       0x00000001u

#define GR_RELEASE                  0x001Cu
#define GR_RELEASE_IDLE_SHIFT       0
#define GR_RELEASE_IDLE_MASK        0x0000FFFFu
#define GR_RELEASE_KEEP_SHIFT       16
#define GR_RELEASE_KEEP_MASK        0x001F0000u
#define GR_RELEASE_RESET            0x00101000u

#define GR_ECC_CTRL                 0x0028u
#define GR_ECC_CTRL_SCRUB_SHIFT     0
#define GR_ECC_CTRL_SCRUB_MASK      0x00000001u
#define GR_ECC_CTRL_INTERVAL_SHIFT  16
#define GR_ECC_CTRL_INTERVAL_MASK   0xFFFF0000u
#define GR_ECC_CTRL_RESET           0x01000001u

/* INTERRUPTS: bits 0 to 13 one per drop cause, 16 to 19 memory errors, fences and disables */
#define GR_IRQ_STATUS               0x0020u
#define GR_IRQ_ENABLE               0x0024u
#define GR_IRQ_CAUSES_SHIFT         0
#define GR_IRQ_CAUSES_MASK          0x00003FFFu
#define GR_IRQ_ECC_CORR_SHIFT       16
#define GR_IRQ_ECC_CORR_MASK        0x00010000u
#define GR_IRQ_ECC_UNCORR_SHIFT     17
#define GR_IRQ_ECC_UNCORR_MASK      0x00020000u
#define GR_IRQ_FENCE_SHIFT          18
#define GR_IRQ_FENCE_MASK           0x00040000u
#define GR_IRQ_DISABLE_DONE_SHIFT   19
#define GR_IRQ_DISABLE_DONE_MASK    0x00080000u
#define GR_IRQ_ALL_MASK             0x000F3FFFu

#define GR_DROP_ERR                 0
#define GR_DROP_OVERRUN             1
#define GR_DROP_CRC                 2
#define GR_DROP_VC                  3
#define GR_DROP_CLASS               4
#define GR_DROP_LENGTH              5
#define GR_DROP_FRAMING             6
#define GR_DROP_MISS                7
#define GR_DROP_PHASE               8
#define GR_DROP_DISABLED            9
#define GR_DROP_LINK                10
#define GR_DROP_FENCED              11
#define GR_DROP_POISON              12
#define GR_DROP_FLUSH               13
#define GR_DROP_CAUSES              14

/* COUNTERS AND PER-CLASS REGISTERS */
#define GR_DROP_COUNT(c)            (0x0040u + 4u * (unsigned)(c))

/* Shadowed: written and read in the shadow bank, in force after a swap */
#define GR_CLASS_PROFILE(c)         (0x0080u + 4u * (unsigned)(c))
#define GR_CLASS_PROFILE_MODE_SHIFT    0
#define GR_CLASS_PROFILE_MODE_MASK     0x00000003u
#define GR_CLASS_PROFILE_ORDERED_SHIFT 2
#define GR_CLASS_PROFILE_ORDERED_MASK  0x00000004u
#define GR_CLASS_PROFILE_BIAS_SHIFT    4
#define GR_CLASS_PROFILE_BIAS_MASK     0x000000F0u
#define GR_ROUTE_DET                0u
#define GR_ROUTE_ADAPTIVE           1u
#define GR_ROUTE_UGAL               2u

/* Shadowed; a quantum of 0 acts as 1 */
#define GR_CLASS_QUANTUM(c)         (0x0090u + 4u * (unsigned)(c))
#define GR_CLASS_QUANTUM_SCHED_SHIFT   0
#define GR_CLASS_QUANTUM_SCHED_MASK    0x000000FFu
#define GR_CLASS_QUANTUM_EGRESS_SHIFT  16
#define GR_CLASS_QUANTUM_EGRESS_MASK   0xFFFF0000u
#define GR_CLASS_QUANTUM_RESET         0x08000010u

#define GR_THRESHOLD(c)             (0x00A0u + 4u * (unsigned)(c))
#define GR_THRESHOLD_IBUF_SHIFT     0
#define GR_THRESHOLD_IBUF_MASK      0x00000007u
#define GR_THRESHOLD_OBUF_SHIFT     8
#define GR_THRESHOLD_OBUF_MASK      0x00000700u
#define GR_THRESHOLD_RESET          0x00000303u
#define GR_ALPHA_ONE                3u

#define GR_ECN_THRESHOLD(c)         (0x00B0u + 4u * (unsigned)(c))
#define GR_ECN_THRESHOLD_SHIFT      0
#define GR_ECN_THRESHOLD_MASK       0x000003FFu
#define GR_ECN_THRESHOLD_RESET      0x000003FFu

/* Shadowed; entries of GR_UGAL_LIST in use, 0 acts as 1 */
#define GR_UGAL_COUNT               0x00C0u
#define GR_UGAL_COUNT_SHIFT         0
#define GR_UGAL_COUNT_MASK          0x000001FFu
#define GR_UGAL_COUNT_RESET         0x00000001u

/* PORTS */
#define GR_PORT_CTRL(p)             (0x0100u + 4u * (unsigned)(p))
#define GR_PORT_CTRL_ENABLE_SHIFT   0
#define GR_PORT_CTRL_ENABLE_MASK    0x00000001u
#define GR_PORT_CTRL_TYPE_SHIFT     1
#define GR_PORT_CTRL_TYPE_MASK      0x00000006u
#define GR_PORT_CTRL_PACE_SHIFT     4
#define GR_PORT_CTRL_PACE_MASK      0x00000030u
#define GR_PORT_ENDPOINT            0u
#define GR_PORT_LOCAL               1u
#define GR_PORT_GLOBAL              2u
#define GR_PACE_100G                0u
#define GR_PACE_50G                 1u
#define GR_PACE_25G                 2u

#define GR_PORT_STATUS(p)           (0x0200u + 4u * (unsigned)(p))
#define GR_PORT_STATUS_READY_SHIFT  0
#define GR_PORT_STATUS_READY_MASK   0x00000001u
#define GR_PORT_STATUS_BUSY_SHIFT   1
#define GR_PORT_STATUS_BUSY_MASK    0x00000002u
#define GR_PORT_STATUS_FLUSHED_SHIFT 2
#define GR_PORT_STATUS_FLUSHED_MASK 0x00000004u
#define GR_PORT_STATUS_IN_FENCED_SHIFT 3
#define GR_PORT_STATUS_IN_FENCED_MASK  0x00000008u
#define GR_PORT_STATUS_OUT_FENCED_SHIFT 16
#define GR_PORT_STATUS_OUT_FENCED_MASK  0x0FFF0000u

/* ROUTE TABLES, written to and read from the shadow bank */
#define GR_GROUP_TABLE(i)           (0x1000u + 4u * (unsigned)(i))
#define GR_GROUP_ENTRIES            256u
#define GR_SWITCH_TABLE(i)          (0x1400u + 4u * (unsigned)(i))
#define GR_SWITCH_ENTRIES           64u
#define GR_ENDPOINT_TABLE(i)        (0x1500u + 4u * (unsigned)(i))
#define GR_ENDPOINT_ENTRIES         64u
#define GR_UGAL_LIST(i)             (0x1600u + 4u * (unsigned)(i))
#define GR_UGAL_LIST_ENTRIES        256u
#define GR_UGAL_LIST_GROUP_SHIFT    0
#define GR_UGAL_LIST_GROUP_MASK     0x000000FFu

#define GR_TABLE_VALID_SHIFT        31
#define GR_TABLE_VALID_MASK         0x80000000u
#define GR_TABLE_ALTERNATE_SHIFT    8
#define GR_TABLE_ALTERNATE_MASK     0x0000FF00u
#define GR_TABLE_PORT_SHIFT         0
#define GR_TABLE_PORT_MASK          0x000000FFu

/* ERROR COUNTERS: a write clears, counts saturate */
#define GR_ECC_COUNT(p, k)          (0x2000u + 32u * (unsigned)(p) + 4u * (unsigned)(k))
#define GR_ECC_IN_CELL_CORR         0
#define GR_ECC_IN_CELL_UNCORR       1
#define GR_ECC_IN_PTR_CORR          2
#define GR_ECC_IN_PTR_UNCORR        3
#define GR_ECC_OUT_CELL_CORR        4
#define GR_ECC_OUT_CELL_UNCORR      5
#define GR_ECC_OUT_PTR_CORR         6
#define GR_ECC_OUT_PTR_UNCORR       7
#define GR_ECC_KINDS                8

/* STATISTICS: read the low word first, it latches the high word */
#define GR_STATS_LO(p, c, k) \
  (0x8000u + 8u * (16u * (4u * (unsigned)(p) + (unsigned)(c)) + (unsigned)(k)))
#define GR_STATS_HI(p, c, k)        (GR_STATS_LO(p, c, k) + 4u)
#define GR_STAT_RX_PKTS             0
#define GR_STAT_RX_BYTES            1
#define GR_STAT_TX_PKTS             2
#define GR_STAT_TX_BYTES            3
#define GR_STAT_RX_DROPS            4
#define GR_STAT_TX_DROPS            5
#define GR_STAT_ECN                 6
#define GR_STAT_STALL               7
#define GR_STAT_KINDS               8

#endif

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

#define GR_IDENTITY                 0x0010u
#define GR_IDENTITY_GROUP_SHIFT     0
#define GR_IDENTITY_GROUP_MASK      0x000000FFu
#define GR_IDENTITY_SWITCH_SHIFT    8
#define GR_IDENTITY_SWITCH_MASK     0x00003F00u

#define GR_SWAP                     0x0014u
#define GR_SWAP_GO_MASK             0x00000001u

#define GR_CLASS_STRICT             0x0018u
#define GR_CLASS_STRICT_MASK        0x0000000Fu

/* INTERRUPTS, one bit per drop cause */
#define GR_IRQ_STATUS               0x0020u
#define GR_IRQ_ENABLE               0x0024u
#define GR_IRQ_CAUSES_MASK          0x000007FFu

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
#define GR_DROP_CAUSES              11

/* COUNTERS AND PER-CLASS REGISTERS */
#define GR_DROP_COUNT(c)            (0x0040u + 4u * (unsigned)(c))

#define GR_CLASS_PROFILE(c)         (0x0080u + 4u * (unsigned)(c))
#define GR_CLASS_PROFILE_MODE_SHIFT    0
#define GR_CLASS_PROFILE_MODE_MASK     0x00000003u
#define GR_CLASS_PROFILE_ORDERED_SHIFT 2
#define GR_CLASS_PROFILE_ORDERED_MASK  0x00000004u
#define GR_ROUTE_DET                0u
#define GR_ROUTE_ADAPTIVE           1u
#define GR_ROUTE_UGAL               2u

#define GR_THRESHOLD(c)             (0x00A0u + 4u * (unsigned)(c))
#define GR_THRESHOLD_IBUF_SHIFT     0
#define GR_THRESHOLD_IBUF_MASK      0x00000007u
#define GR_THRESHOLD_OBUF_SHIFT     8
#define GR_THRESHOLD_OBUF_MASK      0x00000700u

/* PORTS */
#define GR_PORT_CTRL(p)             (0x0100u + 4u * (unsigned)(p))
#define GR_PORT_CTRL_ENABLE_SHIFT   0
#define GR_PORT_CTRL_ENABLE_MASK    0x00000001u
#define GR_PORT_CTRL_TYPE_SHIFT     1
#define GR_PORT_CTRL_TYPE_MASK      0x00000006u
#define GR_PORT_ENDPOINT            0u
#define GR_PORT_LOCAL               1u
#define GR_PORT_GLOBAL              2u

/* ROUTE TABLES, written to and read from the shadow bank */
#define GR_GROUP_TABLE(i)           (0x1000u + 4u * (unsigned)(i))
#define GR_GROUP_ENTRIES            256u
#define GR_SWITCH_TABLE(i)          (0x1400u + 4u * (unsigned)(i))
#define GR_SWITCH_ENTRIES           64u
#define GR_ENDPOINT_TABLE(i)        (0x1500u + 4u * (unsigned)(i))
#define GR_ENDPOINT_ENTRIES         64u

#define GR_TABLE_VALID_SHIFT        31
#define GR_TABLE_VALID_MASK         0x80000000u
#define GR_TABLE_ALTERNATE_SHIFT    8
#define GR_TABLE_ALTERNATE_MASK     0x0000FF00u
#define GR_TABLE_PORT_SHIFT         0
#define GR_TABLE_PORT_MASK          0x000000FFu

#endif

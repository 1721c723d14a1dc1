/* Cochineal-SW register map, APB4 byte offsets and fields */
#ifndef CSW_REGS_H
#define CSW_REGS_H

/* Identification and build */
#define CSW_ID                          0x000u
#define CSW_ID_VALUE                    0x43535701u

#define CSW_BUILD0                      0x004u
#define CSW_BUILD0_NUM_PORTS_SHIFT      0u
#define CSW_BUILD0_NUM_PORTS_MASK       0x0000003Fu
#define CSW_BUILD0_VCS_PER_CLASS_SHIFT  8u
#define CSW_BUILD0_VCS_PER_CLASS_MASK   0x00000700u
#define CSW_BUILD0_FLIT_512_SHIFT       12u
#define CSW_BUILD0_FLIT_512_MASK        0x00001000u
#define CSW_BUILD0_MULTISTAGE_SHIFT     13u
#define CSW_BUILD0_MULTISTAGE_MASK      0x00002000u
#define CSW_BUILD0_NUM_AGENTS_SHIFT     16u
#define CSW_BUILD0_NUM_AGENTS_MASK      0x003F0000u

#define CSW_BUILD1                      0x008u
#define CSW_BUILD1_SF_ENTRIES_K_SHIFT   0u
#define CSW_BUILD1_SF_ENTRIES_K_MASK    0x000003FFu

/* Arbitration and timeouts */
#define CSW_CLASS_WEIGHT                0x020u
#define CSW_CLASS_WEIGHT_RESET          0x04040404u
#define CSW_CLASS_WEIGHT_SHIFT(c)       (8u * (c))
#define CSW_CLASS_WEIGHT_MASK(c)        (0xFFu << CSW_CLASS_WEIGHT_SHIFT(c))

#define CSW_AGE_LIMIT                   0x024u
#define CSW_AGE_LIMIT_RESET             0x00000010u
#define CSW_AGE_LIMIT_SHIFT             0u
#define CSW_AGE_LIMIT_MASK              0x000000FFu

#define CSW_HEAD_TIMEOUT                0x028u
#define CSW_HEAD_TIMEOUT_RESET          0x00001000u
#define CSW_HEAD_TIMEOUT_SHIFT          0u
#define CSW_HEAD_TIMEOUT_MASK           0x0000FFFFu

#define CSW_TRK_TIMEOUT                 0x02Cu
#define CSW_TRK_TIMEOUT_RESET           0x00001000u
#define CSW_TRK_TIMEOUT_SHIFT           0u
#define CSW_TRK_TIMEOUT_MASK            0x0000FFFFu

#define CSW_CRD_TIMEOUT                 0x034u
#define CSW_CRD_TIMEOUT_RESET           0x00001000u
#define CSW_CRD_TIMEOUT_SHIFT           0u
#define CSW_CRD_TIMEOUT_MASK            0x0000FFFFu

/* Bit p set while tx port p is stalled for credit */
#define CSW_CRD_STALLED                 0x038u

/* Message classes, as used by CLASS_WEIGHT */
#define CSW_CLS_REQ                     0u
#define CSW_CLS_SNP                     1u
#define CSW_CLS_RSP                     2u
#define CSW_CLS_DAT                     3u

/* Error types, the bit and counter index of each */
#define CSW_ERR_UNROUTABLE              0u
#define CSW_ERR_POISON                  1u
#define CSW_ERR_HEAD_TIMEOUT            2u
#define CSW_ERR_NO_CREDIT               3u
#define CSW_ERR_MALFORMED               4u
#define CSW_ERR_CRD_OVERFLOW            5u
#define CSW_ERR_SF_CORR                 6u
#define CSW_ERR_SF_UNCORR               7u
#define CSW_ERR_TRK_TIMEOUT             8u
#define CSW_ERR_CRD_STALL               9u
#define CSW_NUM_ERR_TYPES               10u

/* Error log */
#define CSW_ERR_STATUS                  0x040u
#define CSW_ERR_STATUS_MASK             0x000003FFu

#define CSW_ERR_IRQ_EN                  0x044u
#define CSW_ERR_IRQ_EN_MASK             0x000003FFu

#define CSW_ERR_CAP_INFO                0x048u
#define CSW_ERR_CAP_INFO_TYPE_SHIFT     0u
#define CSW_ERR_CAP_INFO_TYPE_MASK      0x0000000Fu
#define CSW_ERR_CAP_INFO_PORT_SHIFT     4u
#define CSW_ERR_CAP_INFO_PORT_MASK      0x000001F0u
#define CSW_ERR_CAP_INFO_TX_SHIFT       9u
#define CSW_ERR_CAP_INFO_TX_MASK        0x00000200u
#define CSW_ERR_CAP_INFO_CLASS_SHIFT    10u
#define CSW_ERR_CAP_INFO_CLASS_MASK     0x00000C00u
#define CSW_ERR_CAP_INFO_VALID_SHIFT    31u
#define CSW_ERR_CAP_INFO_VALID_MASK     0x80000000u

/* Captured header word w holds header bits 32w+31:32w */
#define CSW_ERR_CAP_HDR(w)              (0x050u + 4u * (w))
#define CSW_ERR_CAP_HDR_WORDS           4u

#define CSW_ERR_COUNT(t)                (0x080u + 4u * (t))
#define CSW_ERR_COUNT_MASK              0x0000FFFFu

/* Route table, one word per destination ID */
#define CSW_ROUTE(d)                    (0x100u + 4u * (d))
#define CSW_ROUTE_ENTRIES               64u
#define CSW_ROUTE_CANDS                 4u
#define CSW_ROUTE_CAND_SHIFT(k)         (5u * (k))
#define CSW_ROUTE_CAND_MASK(k)          (0x1Fu << CSW_ROUTE_CAND_SHIFT(k))
#define CSW_ROUTE_VALID_SHIFT(k)        (20u + (k))
#define CSW_ROUTE_VALID_MASK(k)         (1u << CSW_ROUTE_VALID_SHIFT(k))

/* Filter builds: agent table, one word per agent index */
#define CSW_AGENT_BASE                  0x200u
#define CSW_AGENT_LAST                  0x2FCu
#define CSW_AGENT(i)                    (0x200u + 4u * (i))
#define CSW_AGENT_NODE_SHIFT            0u
#define CSW_AGENT_NODE_MASK             0x0000003Fu
#define CSW_AGENT_PORT_SHIFT            8u
#define CSW_AGENT_PORT_MASK             0x00001F00u
#define CSW_AGENT_VALID_SHIFT           31u
#define CSW_AGENT_VALID_MASK            0x80000000u

/* Filter builds: control and status */
#define CSW_SF_BASE                     0x300u
#define CSW_SF_LAST                     0x33Cu

#define CSW_SF_CTRL                     0x300u
#define CSW_SF_CTRL_RESET               0x00000001u
#define CSW_SF_CTRL_BROADCAST_SHIFT     0u
#define CSW_SF_CTRL_BROADCAST_MASK      0x00000001u
#define CSW_SF_CTRL_INIT_SHIFT          1u
#define CSW_SF_CTRL_INIT_MASK           0x00000002u

#define CSW_SF_STATUS                   0x304u
#define CSW_SF_STATUS_INIT_DONE_SHIFT   0u
#define CSW_SF_STATUS_INIT_DONE_MASK    0x00000001u
#define CSW_SF_STATUS_BROADCAST_SHIFT   1u
#define CSW_SF_STATUS_BROADCAST_MASK    0x00000002u
#define CSW_SF_STATUS_UNCORR_SHIFT      2u
#define CSW_SF_STATUS_UNCORR_MASK       0x00000004u
#define CSW_SF_STATUS_BI_TIMEOUT_SHIFT  3u
#define CSW_SF_STATUS_BI_TIMEOUT_MASK   0x00000008u

/* Multistage builds, bit m for middle element m */
#define CSW_FENCE_BASE                  0x340u
#define CSW_FENCE_LAST                  0x34Cu
#define CSW_FENCE                       0x340u
#define CSW_FENCE_EMPTY                 0x344u

/* Port flit counters, 32 bits, wrapping */
#define CSW_PORT_RX_FLITS(p)            (0x400u + 8u * (p))
#define CSW_PORT_TX_FLITS(p)            (0x404u + 8u * (p))

#endif /* CSW_REGS_H */

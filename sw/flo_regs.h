#ifndef FLO_REGS_H
#define FLO_REGS_H

/* byte offsets from the block base, every register 32 bits wide */

/* identification */
#define FLO_ID                      0x0000u
#define FLO_ID_VALUE                0x464C5346u
#define FLO_VERSION                 0x0004u
#define FLO_VERSION_VALUE           0x00010000u /* release 1.0 */
#define FLO_VERSION_MAJOR_SHIFT     16
#define FLO_VERSION_MAJOR_MASK      0xFFFF0000u
#define FLO_VERSION_MINOR_SHIFT     0
#define FLO_VERSION_MINOR_MASK      0x0000FFFFu
#define FLO_CONFIG                  0x0008u
#define FLO_CONFIG_N_SHIFT          0
#define FLO_CONFIG_N_MASK           0x000000FFu
#define FLO_CONFIG_M_SHIFT          8
#define FLO_CONFIG_M_MASK           0x0000FF00u
#define FLO_CONFIG_R_SHIFT          16
#define FLO_CONFIG_R_MASK           0x00FF0000u
#define FLO_CONFIG_C_SHIFT          24
#define FLO_CONFIG_C_MASK           0xFF000000u
#define FLO_GROUP_COUNT             0x000Cu

/* control */
#define FLO_CTRL                    0x0010u
#define FLO_CTRL_AUTO_FENCE         0x00000001u

/* interrupts, the same bits in all three registers */
#define FLO_INT_RAW                 0x0020u
#define FLO_INT_ENABLE              0x0024u
#define FLO_INT_STATUS              0x0028u
#define FLO_INT_HDR_ERR             0x00000001u
#define FLO_INT_FRAME_ERR           0x00000002u
#define FLO_INT_ROOM_DROP           0x00000004u
#define FLO_INT_ECC_SINGLE          0x00000008u
#define FLO_INT_ECC_DOUBLE          0x00000010u
#define FLO_INT_FATAL               0x00000020u
#define FLO_INT_FENCE_DONE          0x00000040u
#define FLO_INT_FLUSH_DONE          0x00000080u
#define FLO_INT_ALL                 0x000000FFu

/* first error, cleared by any write */
#define FLO_ERR_LOG                 0x0030u
#define FLO_ERR_LOG_PORT_SHIFT      0
#define FLO_ERR_LOG_PORT_MASK       0x0000003Fu
#define FLO_ERR_LOG_CLASS_SHIFT     12
#define FLO_ERR_LOG_CLASS_MASK      0x00003000u
#define FLO_ERR_LOG_CAUSE_SHIFT     16
#define FLO_ERR_LOG_CAUSE_MASK      0x000F0000u
#define FLO_ERR_LOG_VALID           0x80000000u

#define FLO_CAUSE_HEADER            1u
#define FLO_CAUSE_FRAMING           2u
#define FLO_CAUSE_NO_ROOM           3u
#define FLO_CAUSE_ECC_SINGLE        4u
#define FLO_CAUSE_ECC_DOUBLE        5u
#define FLO_CAUSE_CTL_DOUBLE        6u
#define FLO_CAUSE_COUNT_RANGE       7u
#define FLO_CAUSE_TAG_OVERFLOW      8u

#define FLO_FATAL_STATUS            0x0040u
#define FLO_FATAL_CTL_DOUBLE        0x00000001u
#define FLO_FATAL_COUNT_RANGE       0x00000002u
#define FLO_FATAL_TAG_OVERFLOW      0x00000004u

/* pool caps, in cells above the reserved one */
#define FLO_CAP_MASK                0x000001FFu
#define FLO_IM_LOC_CAP              0x0100u
#define FLO_IM_CLASS_CAP(p)         (0x0110u + 4u * (unsigned)(p))
#define FLO_CM_LOC_CAP              0x0120u
#define FLO_CM_CLASS_CAP(p)         (0x0130u + 4u * (unsigned)(p))
#define FLO_OM_LOC_CAP              0x0140u
#define FLO_OM_CLASS_CAP(p)         (0x0150u + 4u * (unsigned)(p))
#define FLO_IM_LOC_CAP_RESET        16u
#define FLO_IM_CLASS_CAP_RESET      64u
#define FLO_CM_LOC_CAP_RESET        9u
#define FLO_CM_CLASS_CAP_RESET      9u
#define FLO_OM_LOC_CAP_RESET        6u
#define FLO_OM_CLASS_CAP_RESET      6u

/* dwrr quantum in bytes, classes 1 and up */
#define FLO_QUANTUM(p)              (0x0180u + 4u * (unsigned)(p))
#define FLO_QUANTUM_MASK            0x00000FFFu
#define FLO_QUANTUM_RESET           256u

/* fence and flush, one bit per center module or port; FENCE_AUTO is
   write 1 to clear and marks the FENCE_REQ bits that hardware set */
#define FLO_FENCE_REQ               0x0200u
#define FLO_FENCE_STATUS            0x0204u
#define FLO_DRAINING                0x0208u
#define FLO_FENCE_AUTO              0x020Cu
#define FLO_FLUSH_REQ_LO            0x0210u
#define FLO_FLUSH_REQ_HI            0x0214u
#define FLO_FLUSH_EMPTY_LO          0x0218u
#define FLO_FLUSH_EMPTY_HI          0x021Cu
#define FLO_FLUSH_REQ(g)            ((g) < 32u ? FLO_FLUSH_REQ_LO : FLO_FLUSH_REQ_HI)
#define FLO_FLUSH_EMPTY(g)          ((g) < 32u ? FLO_FLUSH_EMPTY_LO : FLO_FLUSH_EMPTY_HI)
#define FLO_PORT_BIT(g)             (1u << ((unsigned)(g) & 31u))

/* moves of pinned queues started by all dispatchers since reset, wrapping */
#define FLO_MOVE_COUNT              0x0220u

/* multicast group table, written through a shadow entry */
#define FLO_GROUP_INDEX             0x0400u
#define FLO_GROUP_MAP_LO            0x0404u
#define FLO_GROUP_MAP_HI            0x0408u
#define FLO_GROUP_CMD               0x040Cu
#define FLO_GROUP_CMD_COMMIT        1u
#define FLO_GROUP_CMD_INVALIDATE    2u

/* per-(port, class) counters */
#define FLO_CELL_BASE               0x1000u
#define FLO_CELL_STRIDE             0x20u
#define FLO_CELL_BLOCK(g, p) \
  (FLO_CELL_BASE + FLO_CELL_STRIDE * (4u * (unsigned)(g) + (unsigned)(p)))
#define FLO_CELLS_IN                0x00u
#define FLO_CELLS_OUT               0x04u
#define FLO_DROP_ROOM               0x08u
#define FLO_DROP_POISON             0x0Cu
#define FLO_DROP_FLUSH              0x10u
#define FLO_ECC_SINGLE              0x14u
#define FLO_ECC_DOUBLE              0x18u
#define FLO_CELL_COUNTER(g, p, counter) (FLO_CELL_BLOCK(g, p) + (counter))

/* per-port error counters, of the input port */
#define FLO_PORT_BASE               0x3000u
#define FLO_PORT_STRIDE             0x8u
#define FLO_HDR_ERR                 0x0u
#define FLO_FRAME_ERR               0x4u
#define FLO_PORT_COUNTER(g, counter) \
  (FLO_PORT_BASE + FLO_PORT_STRIDE * (unsigned)(g) + (counter))

/* latency histograms, bin b holds 8b to 8b+7 cycles, the last bin the rest */
#define FLO_HIST_BASE               0x3400u
#define FLO_HIST_STRIDE             0x40u
#define FLO_HIST_BINS               16u
#define FLO_HIST_BIN_CYCLES         8u
#define FLO_HIST_BIN(p, b) \
  (FLO_HIST_BASE + FLO_HIST_STRIDE * (unsigned)(p) + 4u * (unsigned)(b))

#define FLO_COUNTER_MAX             0xFFFFFFFFu

#endif

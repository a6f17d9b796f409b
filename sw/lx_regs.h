/* =============================================================================
 * lx_regs.h : Landler-XBS register offsets, fields and events
 * ============================================================================= */

#ifndef LX_REGS_H
#define LX_REGS_H

/* ---- Register offsets -------------------------------------------------------- */
#define LX_REG_ID                  0x000u
#define LX_REG_BUILD               0x004u
#define LX_REG_CTRL                0x008u
#define LX_REG_COMMIT              0x00Cu
#define LX_REG_STATUS              0x010u
#define LX_REG_SLOT                0x014u
#define LX_REG_SYNC_CTRL           0x018u
#define LX_REG_TIMING              0x01Cu
#define LX_REG_MC_CTRL             0x020u
#define LX_REG_RESTART_CTRL        0x024u
#define LX_REG_MODE                0x028u
#define LX_REG_PLANE_ENABLE        0x02Cu
#define LX_REG_IN_ENABLE_LO        0x030u
#define LX_REG_IN_ENABLE_HI        0x034u
#define LX_REG_OUT_ENABLE_LO       0x038u
#define LX_REG_OUT_ENABLE_HI       0x03Cu
#define LX_REG_INT_STATUS          0x040u
#define LX_REG_INT_ENABLE          0x044u
#define LX_REG_COUNTER_BASE        0x080u
#define LX_REG_PLANE_GRANTS_BASE   0x0C0u
#define LX_REG_LAUNCH_OFFSET_BASE  0x100u
#define LX_REG_LANE_PHASE_BASE     0x200u
#define LX_REG_TX_LANE_BASE        0x300u
#define LX_REG_RX_LANE_BASE        0x340u

#define LX_REG_COUNTER(event)      (LX_REG_COUNTER_BASE + 4u * (unsigned)(event))
#define LX_REG_LAUNCH_OFFSET(port) (LX_REG_LAUNCH_OFFSET_BASE + 4u * (unsigned)(port))
#define LX_REG_LANE_PHASE(port)    (LX_REG_LANE_PHASE_BASE + 4u * (unsigned)(port))

/* Plane registers exist only in builds with more than one plane */
#define LX_REG_PLANE_GRANTS(plane) (LX_REG_PLANE_GRANTS_BASE + 4u * (unsigned)(plane))
#define LX_REG_TX_LANE_LO(plane)   (LX_REG_TX_LANE_BASE + 8u * (unsigned)(plane))
#define LX_REG_TX_LANE_HI(plane)   (LX_REG_TX_LANE_BASE + 8u * (unsigned)(plane) + 4u)
#define LX_REG_RX_LANE_LO(plane)   (LX_REG_RX_LANE_BASE + 8u * (unsigned)(plane))
#define LX_REG_RX_LANE_HI(plane)   (LX_REG_RX_LANE_BASE + 8u * (unsigned)(plane) + 4u)

/* ---- Fixed values ------------------------------------------------------------ */
#define LX_ID_VALUE                0x4C580100u
#define LX_MAX_PORTS               64u
#define LX_MAX_PLANES              4u

/* ---- Field access ------------------------------------------------------------ */
#define LX_FIELD_GET(reg, value)   (((value) & reg##_MASK) >> reg##_SHIFT)
#define LX_FIELD_SET(reg, field)   (((unsigned)(field) << reg##_SHIFT) & reg##_MASK)

/* ---- BUILD ------------------------------------------------------------------- */
#define LX_BUILD_PORTS_SHIFT       0u
#define LX_BUILD_PORTS_MASK        0x0000007Fu
#define LX_BUILD_CLASSES_SHIFT     8u
#define LX_BUILD_CLASSES_MASK      0x00000700u
#define LX_BUILD_SLOT_CYCLES_SHIFT 16u
#define LX_BUILD_SLOT_CYCLES_MASK  0x001F0000u
#define LX_BUILD_SPEEDUP_SHIFT     24u
#define LX_BUILD_SPEEDUP_MASK      0x01000000u
#define LX_BUILD_PLANES_LOG2_SHIFT 25u
#define LX_BUILD_PLANES_LOG2_MASK  0x06000000u

/* ---- CTRL (staged) ----------------------------------------------------------- */
#define LX_CTRL_ENABLE_SHIFT       0u
#define LX_CTRL_ENABLE_MASK        0x00000001u

/* ---- COMMIT ------------------------------------------------------------------ */
#define LX_COMMIT_COMMIT_SHIFT     0u
#define LX_COMMIT_COMMIT_MASK      0x00000001u

/* ---- STATUS ------------------------------------------------------------------ */
#define LX_STATUS_COMMIT_PENDING_SHIFT 0u
#define LX_STATUS_COMMIT_PENDING_MASK  0x00000001u
#define LX_STATUS_RUNNING_SHIFT        1u
#define LX_STATUS_RUNNING_MASK         0x00000002u
#define LX_STATUS_WAIT_SYNC_SHIFT      2u
#define LX_STATUS_WAIT_SYNC_MASK       0x00000004u
#define LX_STATUS_SYNC_LOST_SHIFT      3u
#define LX_STATUS_SYNC_LOST_MASK       0x00000008u
#define LX_STATUS_SLEWING_SHIFT        4u
#define LX_STATUS_SLEWING_MASK         0x00000010u
#define LX_STATUS_INIT_BUSY_SHIFT      5u
#define LX_STATUS_INIT_BUSY_MASK       0x00000020u

/* ---- SLOT -------------------------------------------------------------------- */
#define LX_SLOT_NUMBER_SHIFT       0u
#define LX_SLOT_NUMBER_MASK        0x0000FFFFu

/* ---- SYNC_CTRL (staged) ------------------------------------------------------ */
#define LX_SYNC_CTRL_TOLERANCE_SHIFT 0u
#define LX_SYNC_CTRL_TOLERANCE_MASK  0x00000003u
#define LX_SYNC_CTRL_CONFIRM_SHIFT   8u
#define LX_SYNC_CTRL_CONFIRM_MASK    0x00000F00u
#define LX_SYNC_CTRL_LOSS_SHIFT      16u
#define LX_SYNC_CTRL_LOSS_MASK       0x00FF0000u

/* ---- TIMING (staged) --------------------------------------------------------- */
#define LX_TIMING_CFG_DELAY_SHIFT  0u
#define LX_TIMING_CFG_DELAY_MASK   0x00000007u
#define LX_TIMING_CFG_LEAD_SHIFT   8u
#define LX_TIMING_CFG_LEAD_MASK    0x00000F00u

/* ---- MC_CTRL (staged) -------------------------------------------------------- */
#define LX_MC_CTRL_MC_J_SHIFT      0u
#define LX_MC_CTRL_MC_J_MASK       0x0000007Fu
#define LX_MC_CTRL_WEIGHT_A_SHIFT  8u
#define LX_MC_CTRL_WEIGHT_A_MASK   0x00000F00u
#define LX_MC_CTRL_WEIGHT_F_SHIFT  12u
#define LX_MC_CTRL_WEIGHT_F_MASK   0x0000F000u
#define LX_MC_CTRL_MC_SLOTS_SHIFT  16u
#define LX_MC_CTRL_MC_SLOTS_MASK   0x001F0000u

/* ---- RESTART_CTRL (staged, latched at b(0)) --------------------------------- */
#define LX_RESTART_CTRL_QUIET_SLOTS_SHIFT 0u
#define LX_RESTART_CTRL_QUIET_SLOTS_MASK  0x000000FFu

/* ---- MODE (not staged, ignored while running) ----------------------------------- */
#define LX_MODE_SPEEDUP_SHIFT      0u
#define LX_MODE_SPEEDUP_MASK       0x00000001u

/* ---- PLANE_ENABLE (staged), one bit per plane ------------------------------- */
#define LX_PLANE_ENABLE_SHIFT      0u
#define LX_PLANE_ENABLE_MASK       0x0000000Fu
#define LX_PLANE_BIT(plane)        (1u << (unsigned)(plane))

/* ---- TX_LANE and RX_LANE (staged), one bit per port in LO and HI ------------ */
#define LX_LANE_WORD_PORTS         32u
#define LX_LANE_PORT_BIT(port)     (1u << ((unsigned)(port) % LX_LANE_WORD_PORTS))

/* ---- LAUNCH_OFFSET[p] (staged) and LANE_PHASE[p] ----------------------------- */
#define LX_LAUNCH_OFFSET_OFFSET_SHIFT 0u
#define LX_LAUNCH_OFFSET_OFFSET_MASK  0x0000003Fu
#define LX_LANE_PHASE_PHASE_SHIFT     0u
#define LX_LANE_PHASE_PHASE_MASK      0x0000001Fu
#define LX_LANE_PHASE_VALID_SHIFT     8u
#define LX_LANE_PHASE_VALID_MASK      0x00000100u

/* ---- Reset values ------------------------------------------------------------ */
#define LX_RESET_CTRL              0x00000000u
#define LX_RESET_SYNC_CTRL         0x00100301u
#define LX_RESET_TIMING            0x00000002u
#define LX_RESET_MC_CTRL           0x00081F08u
#define LX_RESET_RESTART_CTRL      0x00000010u
#define LX_RESET_MODE              0x00000000u
#define LX_RESET_INT_ENABLE        0x00000000u
#define LX_RESET_LAUNCH_OFFSET     0x00000000u
#define LX_RESET_PLANE_ENABLE(planes) ((1u << (unsigned)(planes)) - 1u)

/* ---- Limits that out-of-range values act as ---------------------------------- */
#define LX_CFG_DELAY_MIN           1u
#define LX_CFG_DELAY_MAX           7u
#define LX_MC_J_MAX                64u
#define LX_MC_SLOTS_PERIOD         16u
#define LX_CFG_LEAD_MAX(slot_cycles)      ((slot_cycles) - 2u)
/* The speedup limit applies only to builds with one plane */
#define LX_SPEEDUP_LEAD_MAX(slot_cycles)  ((slot_cycles) / 2u - 2u)
#define LX_LAUNCH_OFFSET_MAX(slot_cycles) (2u * (slot_cycles))

/* ---- Events: counter index and INT_STATUS / INT_ENABLE bit ------------------- */
#define LX_EVENT_CRC_ERROR           0u
#define LX_EVENT_SEQ_GAP             1u
#define LX_EVENT_LANE_DROP           2u
#define LX_EVENT_LANE_SLIP           3u
#define LX_EVENT_FIELD_ERROR         4u
#define LX_EVENT_REFRESH_DROP        5u
#define LX_EVENT_VOQ_CLAMP           6u
#define LX_EVENT_CREDIT_DROP         7u
#define LX_EVENT_CREDIT_CLIP         8u
#define LX_EVENT_ANNOUNCE_DROP       9u
#define LX_EVENT_RESYNC              10u
#define LX_EVENT_SYNC_LOSS           11u
#define LX_EVENT_LAUNCH_LATE         12u
#define LX_EVENTS                  13u

#define LX_EVENT_BIT(event)          (1u << (unsigned)(event))
#define LX_INT_ALL_MASK            0x00001FFFu

#define LX_COUNTER_SATURATED       0xFFFFFFFFu

#endif /* LX_REGS_H */

/* Piacenza-PCIeSW registers of the APB register block */

#ifndef PZA_REGS_H
#define PZA_REGS_H

#define PZA_NUM_PORTS 9u
#define PZA_NUM_ERROR_KINDS 15u

/* Identification */
#define PZA_ID 0x000u
#define PZA_ID_VALUE 0x505A0100u
#define PZA_ID_BLOCK_SHIFT 16u
#define PZA_ID_BLOCK_MASK 0xFFFF0000u
#define PZA_ID_MAJOR_SHIFT 8u
#define PZA_ID_MAJOR_MASK 0x0000FF00u
#define PZA_ID_MINOR_SHIFT 0u
#define PZA_ID_MINOR_MASK 0x000000FFu

/* Strap */
#define PZA_STRAP 0x004u
#define PZA_STRAP_LANE_MODE_SHIFT 0u
#define PZA_STRAP_LANE_MODE_MASK 0x00000003u
#define PZA_STRAP_LANE_MODE_X16 0u
#define PZA_STRAP_LANE_MODE_X8 1u
#define PZA_STRAP_LANE_MODE_X4 2u
#define PZA_STRAP_ACTIVE_SHIFT 16u
#define PZA_STRAP_ACTIVE_MASK 0x01FF0000u

/* Containment trigger and release, write-1 pulses */
#define PZA_CONTAIN_TRIGGER 0x008u
#define PZA_CONTAIN_RELEASE 0x00Cu
#define PZA_CONTAIN_PORT_MASK 0x000001FEu
#define PZA_CONTAIN_PORT(p) (1u << (p))

/* Tracker age-out, units of 1,024 clk cycles, 0 disables */
#define PZA_TRACKER_TIMEOUT 0x010u
#define PZA_TRACKER_TIMEOUT_TIME_SHIFT 0u
#define PZA_TRACKER_TIMEOUT_TIME_MASK 0x0000FFFFu
#define PZA_TRACKER_TIMEOUT_RESET 0x0000FFFFu

/* Management interrupt */
#define PZA_IRQ_STATUS 0x014u
#define PZA_IRQ_ENABLE 0x018u
#define PZA_IRQ_CONTAIN_MASK 0x000001FEu
#define PZA_IRQ_CONTAIN(p) (1u << (p))
#define PZA_IRQ_AGE_OUT_MASK 0x01FE0000u
#define PZA_IRQ_AGE_OUT(p) (1u << (16u + (p)))

/* Containment trigger masks, one bit per error kind */
#define PZA_CONTAIN_MASK(p) (0x040u + 4u * (p))
#define PZA_CONTAIN_MASK_ERROR_MASK 0x00007FFFu

/* Containment status */
#define PZA_CONTAIN_STATUS(p) (0x080u + 4u * (p))
#define PZA_CONTAIN_STATUS_TRIGGERED 0x00000001u
#define PZA_CONTAIN_STATUS_CAUSE_SHIFT 1u
#define PZA_CONTAIN_STATUS_CAUSE_MASK 0x00000006u
#define PZA_CONTAIN_STATUS_QUIET 0x00000008u
#define PZA_CONTAIN_CAUSE_NONE 0u
#define PZA_CONTAIN_CAUSE_ERROR 1u
#define PZA_CONTAIN_CAUSE_SURPRISE_DOWN 2u
#define PZA_CONTAIN_CAUSE_SOFTWARE 3u

/* Peer-to-peer egress masks, one bit per egress port */
#define PZA_P2P_MASK(p) (0x0C0u + 4u * (p))
#define PZA_P2P_MASK_EGRESS_MASK 0x000001FFu
#define PZA_P2P_MASK_RESET 0x000001FFu
#define PZA_P2P_MASK_EGRESS(e) (1u << (e))

/* Per-port counters */
#define PZA_COUNT_BASE(p) (0x400u + 0x80u * (p))
#define PZA_COUNT_TLP_IN_LO(p) (PZA_COUNT_BASE(p) + 0x00u)
#define PZA_COUNT_TLP_IN_HI(p) (PZA_COUNT_BASE(p) + 0x04u)
#define PZA_COUNT_TLP_OUT_LO(p) (PZA_COUNT_BASE(p) + 0x08u)
#define PZA_COUNT_TLP_OUT_HI(p) (PZA_COUNT_BASE(p) + 0x0Cu)
#define PZA_COUNT_DW_IN_LO(p) (PZA_COUNT_BASE(p) + 0x10u)
#define PZA_COUNT_DW_IN_HI(p) (PZA_COUNT_BASE(p) + 0x14u)
#define PZA_COUNT_DW_OUT_LO(p) (PZA_COUNT_BASE(p) + 0x18u)
#define PZA_COUNT_DW_OUT_HI(p) (PZA_COUNT_BASE(p) + 0x1Cu)
#define PZA_COUNT_ERROR(p, k) (PZA_COUNT_BASE(p) + 0x20u + 4u * (k))

/* Error kinds: bit in PZA_CONTAIN_MASK and index k of PZA_COUNT_ERROR */
#define PZA_ERROR_ECRC 0u
#define PZA_ERROR_COMPLETER_ABORT 1u
#define PZA_ERROR_UNEXPECTED_COMPLETION 2u
#define PZA_ERROR_UNSUPPORTED_REQUEST 3u
#define PZA_ERROR_POISONED_TLP 4u
#define PZA_ERROR_MALFORMED_TLP 5u
#define PZA_ERROR_RECEIVER_OVERFLOW 6u
#define PZA_ERROR_FC_PROTOCOL 7u
#define PZA_ERROR_SURPRISE_DOWN 8u
#define PZA_ERROR_DL_PROTOCOL 9u
#define PZA_ERROR_REPLAY_TIMER_TIMEOUT 10u
#define PZA_ERROR_REPLAY_NUM_ROLLOVER 11u
#define PZA_ERROR_BAD_DLLP 12u
#define PZA_ERROR_BAD_TLP 13u
#define PZA_ERROR_RECEIVER_ERROR 14u

#endif

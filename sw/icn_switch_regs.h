/* Inconnu-TSN register map for software: byte addresses on the APB bus */

#ifndef ICN_SWITCH_REGS_H
#define ICN_SWITCH_REGS_H

/* Ports */
#define ICN_NUM_PORTS                 15u
#define ICN_TRUNK_BASE                12u
#define ICN_HOST_PORT                 14u

/* Regions, selected by address bits 15:12 */
#define ICN_RGN_GLOBAL                0x0u
#define ICN_RGN_PORT                  0x1u
#define ICN_RGN_MIB                   0x2u
#define ICN_RGN_FDB                   0x3u
#define ICN_RGN_VLAN                  0x4u
#define ICN_RGN_BQM                   0x5u
#define ICN_RGN_HOST                  0x6u
#define ICN_RGN_TIME                  0x7u
#define ICN_RGN_SCHED                 0x8u
#define ICN_RGN_TS                    0x9u
#define ICN_RGN_STREAM                0xAu
#define ICN_RGN_QCI                   0xBu
#define ICN_RGN_FRER                  0xCu

#define ICN_RGN_GLOBAL_BASE           0x0000u
#define ICN_RGN_PORT_BASE             0x1000u
#define ICN_RGN_MIB_BASE              0x2000u
#define ICN_RGN_FDB_BASE              0x3000u
#define ICN_RGN_VLAN_BASE             0x4000u
#define ICN_RGN_BQM_BASE              0x5000u
#define ICN_RGN_HOST_BASE             0x6000u
#define ICN_RGN_TIME_BASE             0x7000u
#define ICN_RGN_SCHED_BASE            0x8000u
#define ICN_RGN_TS_BASE               0x9000u
#define ICN_RGN_STREAM_BASE           0xA000u
#define ICN_RGN_QCI_BASE              0xB000u
#define ICN_RGN_FRER_BASE             0xC000u

/* Global registers */
#define ICN_REG_ID                    0x000u
#define ICN_REG_VERSION               0x004u
#define ICN_REG_STATUS                0x008u
#define ICN_REG_SCRATCH               0x00Cu
#define ICN_REG_IRQ_STATUS            0x010u
#define ICN_REG_IRQ_ENABLE            0x014u
#define ICN_REG_JABBER_LIMIT          0x020u
#define ICN_REG_RX_TIMEOUT            0x024u
#define ICN_REG_TX_STALL              0x028u
#define ICN_REG_TX_MAX_BYTES          0x02Cu

#define ICN_ID_VALUE                  0x49434E54u
#define ICN_VERSION_VALUE             0x00010000u
#define ICN_STATUS_INIT_DONE_MASK     0x00000001u

/* The guard limits are 16 bits wide */
#define ICN_JABBER_LIMIT_MASK         0x0000FFFFu
#define ICN_RX_TIMEOUT_MASK           0x0000FFFFu
#define ICN_TX_STALL_MASK             0x0000FFFFu
#define ICN_TX_MAX_BYTES_MASK         0x0000FFFFu

/* Interrupt status and enable: bit numbers and masks */
#define ICN_IRQ_RX_CUTOFF             0u
#define ICN_IRQ_TX_CUTOFF             1u
#define ICN_IRQ_FDB_DONE              2u
#define ICN_IRQ_HOST_RX               3u
#define ICN_IRQ_HOST_TX               4u
#define ICN_IRQ_PPS                   5u
#define ICN_IRQ_LEARN_FULL            6u
#define ICN_IRQ_VERIFY_FAIL           7u
#define ICN_IRQ_GATE_CHANGE           8u
#define ICN_IRQ_GATE_ERROR            9u
#define ICN_IRQ_TX_TS                 10u
#define ICN_IRQ_FRER_LATENT           11u

#define ICN_IRQ_RX_CUTOFF_MASK        0x01u
#define ICN_IRQ_TX_CUTOFF_MASK        0x02u
#define ICN_IRQ_FDB_DONE_MASK         0x04u
#define ICN_IRQ_HOST_RX_MASK          0x08u
#define ICN_IRQ_HOST_TX_MASK          0x10u
#define ICN_IRQ_PPS_MASK              0x20u
#define ICN_IRQ_LEARN_FULL_MASK       0x40u
#define ICN_IRQ_VERIFY_FAIL_MASK      0x80u
#define ICN_IRQ_GATE_CHANGE_MASK      0x100u
#define ICN_IRQ_GATE_ERROR_MASK       0x200u
#define ICN_IRQ_TX_TS_MASK            0x400u
#define ICN_IRQ_FRER_LATENT_MASK      0x800u
#define ICN_IRQ_ALL_MASK              0x3FFu  /* bits that exist today, 0 to 9 */

/* Port registers: port p at ICN_RGN_PORT_BASE + p * ICN_REG_PORT_STRIDE */
#define ICN_REG_PORT_STRIDE           0x040u
#define ICN_REG_PORT_CTRL             0x000u
#define ICN_REG_PORT_VLAN             0x004u
#define ICN_REG_PORT_PCP_MAP          0x008u
#define ICN_REG_PORT_STATUS           0x00Cu
#define ICN_REG_PORT_REENABLE         0x010u
#define ICN_REG_PORT_MM_CTRL          0x014u
#define ICN_REG_PORT_MM_STATUS        0x018u
#define ICN_REG_PORT_PREEMPT          0x01Cu

#define ICN_PORT_CTRL_RX_ENABLE_MASK  0x00000001u
#define ICN_PORT_CTRL_TX_ENABLE_MASK  0x00000002u
#define ICN_PORT_VLAN_PVID_MASK       0x00000FFFu
#define ICN_PORT_VLAN_PVID_SHIFT      0u
#define ICN_PORT_VLAN_PCP_MASK        0x00007000u
#define ICN_PORT_VLAN_PCP_SHIFT       12u
#define ICN_PORT_PCP_MAP_CLASS_MASK   0x7u    /* class of PCP n at bits 3n+2:3n */
#define ICN_PORT_PCP_MAP_CLASS_SHIFT  3u      /* shift per PCP value */
#define ICN_PORT_STATUS_RX_CUT_MASK   0x00000001u
#define ICN_PORT_STATUS_TX_CUT_MASK   0x00000002u
#define ICN_PORT_STATUS_RX_RESET_MASK 0x00000004u
#define ICN_PORT_STATUS_TX_RESET_MASK 0x00000008u
#define ICN_PORT_REENABLE_RX_MASK     0x00000001u
#define ICN_PORT_REENABLE_TX_MASK     0x00000002u
#define ICN_MM_CTRL_ENABLE_MASK       0x00000001u
#define ICN_MM_CTRL_NO_VERIFY_MASK    0x00000002u
#define ICN_MM_CTRL_ADD_FRAG_SHIFT    2u
#define ICN_MM_CTRL_ADD_FRAG_MASK     0x0000000Cu
#define ICN_MM_CTRL_VERIFY_TIME_SHIFT 8u
#define ICN_MM_CTRL_VERIFY_TIME_MASK  0x00007F00u
#define ICN_MM_CTRL_VERIFY_LIMIT_SHIFT 16u
#define ICN_MM_CTRL_VERIFY_LIMIT_MASK 0x000F0000u
#define ICN_MM_STATUS_VERIFY_MASK     0x00000007u
#define ICN_MM_STATUS_ACTIVE_MASK     0x00000008u
#define ICN_MM_STATUS_HOLD_MASK       0x00000010u

/* Counters: counter c of port p at ICN_RGN_MIB_BASE + p * ICN_MIB_PORT_STRIDE + 4 * c */
#define ICN_MIB_PORT_STRIDE           0x100u
#define ICN_MIB_PORT_WORDS            64u
#define ICN_MIB_RX_FRAMES             0u
#define ICN_MIB_RX_OCTETS_LO          1u
#define ICN_MIB_RX_OCTETS_HI          2u
#define ICN_MIB_TX_FRAMES             3u
#define ICN_MIB_TX_OCTETS_LO          4u
#define ICN_MIB_TX_OCTETS_HI          5u
#define ICN_MIB_TX_UNDERRUN           6u
#define ICN_MIB_RX_CUTOFF             7u
#define ICN_MIB_RX_REENABLE           8u
#define ICN_MIB_TX_CUTOFF             9u
#define ICN_MIB_TX_REENABLE           10u
#define ICN_MIB_LEARN_FULL            11u
#define ICN_MIB_MM_ASS_ERROR          12u
#define ICN_MIB_MM_SMD_ERROR          13u
#define ICN_MIB_MM_ASS_OK             14u
#define ICN_MIB_MM_FRAG_RX            15u
#define ICN_MIB_MM_FRAG_TX            16u
#define ICN_MIB_MM_HOLD               17u
#define ICN_MIB_MM_VERIFY_FAIL        18u
#define ICN_MIB_TX_OVERRUN            19u
#define ICN_MIB_DROP_BASE             32u     /* counter of drop reason r is 32 + r */

/* Drop reason codes */
#define ICN_RSN_OK                    0u
#define ICN_RSN_FCS                   1u
#define ICN_RSN_RUNT                  2u
#define ICN_RSN_OVERSIZE              3u
#define ICN_RSN_RX_ERROR              4u
#define ICN_RSN_JABBER                5u
#define ICN_RSN_RX_TIMEOUT            6u
#define ICN_RSN_REASSEMBLY            7u
#define ICN_RSN_RX_RESET              8u
#define ICN_RSN_VLAN_INGRESS          9u
#define ICN_RSN_NO_DEST               10u
#define ICN_RSN_NO_BUFFER             11u
#define ICN_RSN_ADMISSION             12u
#define ICN_RSN_NO_DESC               13u
#define ICN_RSN_MAX_SDU               14u
#define ICN_RSN_BLOCKED               15u
#define ICN_RSN_GATE_CLOSED           16u
#define ICN_RSN_METER_RED             17u
#define ICN_RSN_FRER_DUP              18u
#define ICN_RSN_FRER_ROGUE            19u
#define ICN_RSN_PORT_DOWN             20u
#define ICN_RSN_RX_DISABLED           21u
#define ICN_RSN_TX_MAX_SDU            22u
#define ICN_RSN_COUNT                 23u

/* FDB */
#define ICN_REG_FDB_MAC_LO            0x000u
#define ICN_REG_FDB_MAC_HI            0x004u
#define ICN_REG_FDB_PORTS             0x008u
#define ICN_REG_FDB_CMD               0x00Cu
#define ICN_REG_FDB_STATUS            0x010u
#define ICN_REG_FDB_AGE_TIME          0x014u

#define ICN_FDB_MAC_HI_MAC_MASK       0x0000FFFFu
#define ICN_FDB_MAC_HI_VID_MASK       0x0FFF0000u
#define ICN_FDB_MAC_HI_VID_SHIFT      16u
#define ICN_FDB_PORTS_PORTS_MASK      0x00007FFFu
#define ICN_FDB_PORTS_VALID_MASK      0x10000000u
#define ICN_FDB_PORTS_AGE_MASK        0x60000000u
#define ICN_FDB_PORTS_AGE_SHIFT       29u
#define ICN_FDB_PORTS_STATIC_MASK     0x80000000u
#define ICN_FDB_CMD_OP_MASK           0x0000000Fu
#define ICN_FDB_CMD_INDEX_MASK        0x07FF0000u
#define ICN_FDB_CMD_INDEX_SHIFT       16u
#define ICN_FDB_STATUS_BUSY_MASK      0x00000001u
#define ICN_FDB_STATUS_FOUND_MASK     0x00000002u
#define ICN_FDB_STATUS_FULL_MASK      0x00000004u

#define ICN_FDB_OP_LOOKUP             1u
#define ICN_FDB_OP_WRITE              2u
#define ICN_FDB_OP_DELETE             3u
#define ICN_FDB_OP_READ               4u
#define ICN_FDB_OP_FLUSH              5u

/* VLAN table */
#define ICN_REG_VLAN_VID              0x000u
#define ICN_REG_VLAN_MEMBERS          0x004u
#define ICN_REG_VLAN_UNTAGGED         0x008u
#define ICN_REG_VLAN_CMD              0x00Cu

#define ICN_VLAN_VID_MASK             0x00000FFFu
#define ICN_VLAN_MEMBERS_PORTS_MASK   0x00007FFFu
#define ICN_VLAN_MEMBERS_LEARN_MASK   0x80000000u
#define ICN_VLAN_UNTAGGED_PORTS_MASK  0x00007FFFu
#define ICN_VLAN_CMD_READ             1u
#define ICN_VLAN_CMD_WRITE            2u

/* Buffer and queues */
#define ICN_REG_BQM_FREE_CELLS        0x000u
#define ICN_REG_BQM_FREE_DESC         0x004u
#define ICN_REG_BQM_CELL_RESERVE      0x008u
#define ICN_REG_BQM_DESC_RESERVE      0x00Cu
#define ICN_REG_BQM_FRAME_LIMIT       0x010u
#define ICN_REG_BQM_CLASS_LIMIT       0x020u  /* class c at + 4 * c */
#define ICN_REG_BQM_QUEUE_DEPTH       0x400u  /* queue 8 * port + class at + 4 * queue */
#define ICN_REG_BQM_QUEUE_MAX_SDU     0x800u  /* queue 8 * port + class at + 4 * queue */

#define ICN_BQM_DESC_RESERVE_COUNT_MASK    0x00000FFFu
#define ICN_BQM_DESC_RESERVE_CLASSES_MASK  0x00FF0000u
#define ICN_BQM_DESC_RESERVE_CLASSES_SHIFT 16u
#define ICN_BQM_QUEUE_DEPTH_CELLS_MASK     0x00000FFFu
#define ICN_BQM_QUEUE_DEPTH_FRAMES_MASK    0x0FFF0000u
#define ICN_BQM_QUEUE_DEPTH_FRAMES_SHIFT   16u
#define ICN_BQM_QUEUE_MAX_SDU_LEN_MASK     0x000007FFu  /* 0: no limit */

/* Host port */
#define ICN_REG_HOST_TX_CTRL          0x000u
#define ICN_REG_HOST_TX_DATA          0x004u
#define ICN_REG_HOST_TX_STATUS        0x008u
#define ICN_REG_HOST_RX_STATUS        0x010u
#define ICN_REG_HOST_RX_DATA          0x014u
#define ICN_REG_HOST_RX_POP           0x018u

#define ICN_HOST_TX_CTRL_PORTS_MASK   0x00007FFFu
#define ICN_HOST_TX_CTRL_CLASS_MASK   0x00070000u
#define ICN_HOST_TX_CTRL_CLASS_SHIFT  16u
#define ICN_HOST_TX_CTRL_LEN_MASK     0xFFF00000u
#define ICN_HOST_TX_CTRL_LEN_SHIFT    20u
#define ICN_HOST_TX_LEN_MIN           60u     /* bytes without FCS */
#define ICN_HOST_TX_LEN_MAX           1518u
#define ICN_HOST_TX_STATUS_BUSY_MASK  0x00000001u
#define ICN_HOST_RX_STATUS_READY_MASK 0x00000001u
#define ICN_HOST_RX_STATUS_LEN_MASK   0x00007FF0u
#define ICN_HOST_RX_STATUS_LEN_SHIFT  4u
#define ICN_HOST_RX_STATUS_PORT_MASK  0x000F0000u
#define ICN_HOST_RX_STATUS_PORT_SHIFT 16u

/* PTP clock */
#define ICN_REG_TIME_SEC_HI           0x000u
#define ICN_REG_TIME_SEC_LO           0x004u
#define ICN_REG_TIME_NS               0x008u
#define ICN_REG_TIME_INCR_NS          0x00Cu
#define ICN_REG_TIME_INCR_FRAC        0x010u
#define ICN_REG_TIME_OFFSET           0x014u
#define ICN_REG_TIME_CMD              0x018u
#define ICN_REG_TIME_PPS_WIDTH        0x01Cu
#define ICN_REG_TIME_SET_SEC_HI       0x020u
#define ICN_REG_TIME_SET_SEC_LO       0x024u
#define ICN_REG_TIME_SET_NS           0x028u

#define ICN_TIME_SEC_HI_MASK          0x0000FFFFu
#define ICN_TIME_NS_MASK              0x3FFFFFFFu  /* set values must stay below 10^9 */
#define ICN_TIME_INCR_NS_MASK         0x000000FFu
#define ICN_TIME_NS_PER_SEC           1000000000u
#define ICN_TIME_OFFSET_LIMIT         999999999u   /* largest offset magnitude */
#define ICN_TIME_CMD_CAPTURE_MASK     0x00000001u
#define ICN_TIME_CMD_SET_MASK         0x00000002u
#define ICN_TIME_CMD_ADD_MASK         0x00000004u

/* Scheduled traffic (region 8): list entry layout and port block offsets */
#define ICN_GCL_IVL_LSB                    0x0u
#define ICN_GCL_GATES_LSB                  0x1eu
#define ICN_GCL_OP_LSB                     0x26u
#define ICN_GCL_ENTRIES                    0x40u
#define ICN_GCL_RAM_DEPTH                  0x80u
#define ICN_GCL_OP_SET                     0x0u
#define ICN_GCL_OP_HOLD                    0x1u
#define ICN_GCL_OP_RELEASE                 0x2u
#define ICN_GCL_OP_BAD                     0x3u
#define ICN_GCL_TIME_MIN                   0x28u
#define ICN_GCL_TIME_MAX                   0x3b9ac9ffu
#define ICN_GCL_LEAD_MIN                   0x3e8u
#define ICN_SCH_GATE_CMD                   0x0u
#define ICN_SCH_GATE_STATUS                0x4u
#define ICN_SCH_ADMIN_SEC_HI               0x8u
#define ICN_SCH_ADMIN_SEC_LO               0xcu
#define ICN_SCH_ADMIN_NS                   0x10u
#define ICN_SCH_ADMIN_CYCLE                0x14u
#define ICN_SCH_ADMIN_EXT                  0x18u
#define ICN_SCH_ADMIN_LEN                  0x1cu
#define ICN_SCH_LIST_INDEX                 0x20u
#define ICN_SCH_LIST_GATES                 0x24u
#define ICN_SCH_LIST_INTERVAL              0x28u
#define ICN_SCH_LIST_CMD                   0x2cu
#define ICN_SCH_CHANGE_ERRORS              0x30u
#define ICN_SCH_CHANGE_SEC_HI              0x34u
#define ICN_SCH_CHANGE_SEC_LO              0x38u
#define ICN_SCH_CHANGE_NS                  0x3cu
#define ICN_SCH_OPER_SEC_HI                0x40u
#define ICN_SCH_OPER_SEC_LO                0x44u
#define ICN_SCH_OPER_NS                    0x48u
#define ICN_SCH_OPER_CYCLE                 0x4cu
#define ICN_SCH_OPER_EXT                   0x50u
#define ICN_SCH_OPER_LEN                   0x54u
#define ICN_SCH_CBS_ENABLE                 0x58u
#define ICN_SCH_CBS_CREDIT                 0x60u
#define ICN_SCH_CBS_CLASS                  0x80u
#define ICN_SCH_CBS_STRIDE                 0x10u
#define ICN_SCH_CBS_IDLE                   0x0u
#define ICN_SCH_CBS_SEND                   0x4u
#define ICN_SCH_CBS_HI                     0x8u
#define ICN_SCH_CBS_LO                     0xcu
#define ICN_SCH_CMD_CHANGE                 0x0u
#define ICN_SCH_LIST_READ                  0x1u
#define ICN_SCH_LIST_WRITE                 0x2u
#define ICN_SCH_INDEX_OPER                 0x8u
#define ICN_CBS_FRAC_W                     0x14u
#define ICN_CBS_SLOPE_W                    0x1cu
#define ICN_CBS_LIMIT_W                    0x13u
#define ICN_CBS_INT_W                      0x15u

/* Timestamps (region 9) */
#define ICN_REG_HOST_RX_TS_SEC_HI          0x0u
#define ICN_REG_HOST_RX_TS_SEC_LO          0x4u
#define ICN_REG_HOST_RX_TS_NS              0x8u
#define ICN_REG_HOST_TX_TS_STATUS          0x10u
#define ICN_REG_HOST_TX_TS_SEC_HI          0x14u
#define ICN_REG_HOST_TX_TS_SEC_LO          0x18u
#define ICN_REG_HOST_TX_TS_NS              0x1cu
#define ICN_REG_HOST_TX_TS_INFO            0x20u
#define ICN_REG_HOST_TX_TS_POP             0x24u
#define ICN_REG_HOST_TX_TS_NEXT            0x28u
#define ICN_REG_PHY_LATENCY_BASE           0x100u
#define ICN_REG_PHY_LATENCY_STRIDE         0x8u
#define ICN_REG_RX_PHY_LATENCY             0x0u
#define ICN_REG_TX_PHY_LATENCY             0x4u
#define ICN_HOST_TX_TS_REQ_BIT             0x13u
#define ICN_TS_KIND_EXPRESS                0x0u
#define ICN_TS_KIND_START                  0x1u
#define ICN_TS_LAT_W                       0x20u
#define ICN_TS_BUS_FW                      0x10u
#define ICN_TS_TAG_W                       0x8u
#define ICN_TS_FIFO_DEPTH                  0x10u
#define ICN_TS_FIFO_PTR_W                  0x4u
#define ICN_TS_TRACK                       0x4u

/* Table sizes of the layout build. ICN_SID_ENTRIES, ICN_FRER_FUNCS, ICN_QCI_FILTERS,
 * ICN_QCI_GATES and ICN_QCI_METERS give the full size, as does the interface specification for
 * the buffer, the descriptors and the FDB. A build with smaller tables answers pslverr to any
 * access that names an entry at or above its own size. */
#define ICN_LAYOUT_SID_ENTRIES             0x10u
#define ICN_LAYOUT_QCI_FILTERS             0x20u
#define ICN_LAYOUT_QCI_METERS              0x8u
#define ICN_LAYOUT_FRER_FUNCS              0x40u
#define ICN_LAYOUT_FDB_ENTRIES             0x100u
#define ICN_LAYOUT_BUF_CELLS               0x200u
#define ICN_LAYOUT_NUM_DESC                0x200u
#define ICN_LAYOUT_QCI_GATES               0x8u

/* Stream identification (region 10) and FRER (region 12) */
#define ICN_SID_REG_STRIDE                 0x10u
#define ICN_SID_REG_MAC_LO                 0x0u
#define ICN_SID_REG_MAC_HI                 0x1u
#define ICN_SID_REG_CTRL                   0x2u
#define ICN_SID_ENTRIES                    0x80u
#define ICN_HANDLE_W                       0x7u
#define ICN_FRER_REG_SELECT                0x0u
#define ICN_FRER_REG_PORT_RTAG             0x4u
#define ICN_FRER_REG_LATENT                0x10u
#define ICN_FRER_REG_WINDOW                0x100u
#define ICN_FRER_REG_COUNT                 0x120u
#define ICN_FRER_FUNCS                     0x80u
#define ICN_FRER_COUNTERS                  0x8u
#define ICN_FRER_WIN_CTRL                  0x0u
#define ICN_FRER_WIN_RESET_MSEC            0x1u
#define ICN_FRER_WIN_LAT_DIFF              0x2u
#define ICN_FRER_WIN_LAT_PERIOD            0x3u
#define ICN_FRER_WIN_STATE                 0x4u
#define ICN_FRER_WIN_HISTORY               0x5u
#define ICN_FRER_WIN_GEN_SEQ               0x6u
#define ICN_FRER_WIN_CMD                   0x7u
#define ICN_FRER_CNT_PASSED                0x0u
#define ICN_FRER_CNT_DISCARDED             0x1u
#define ICN_FRER_CNT_OUT_OF_ORDER          0x2u
#define ICN_FRER_CNT_ROGUE                 0x3u
#define ICN_FRER_CNT_LOST                  0x4u
#define ICN_FRER_CNT_TAGLESS               0x5u
#define ICN_FRER_CNT_RESETS                0x6u
#define ICN_FRER_CNT_LATENT_RESETS         0x7u
#define ICN_FRER_MODE_OFF                  0x0u
#define ICN_FRER_MODE_GEN                  0x1u
#define ICN_FRER_MODE_RCVY                 0x2u
#define ICN_FRER_C_MODE_LSB                0x0u
#define ICN_FRER_C_INDIV_BIT               0x2u
#define ICN_FRER_C_NOSEQ_BIT               0x3u
#define ICN_FRER_C_LATENT_BIT              0x4u
#define ICN_FRER_C_HLM1_LSB                0x5u
#define ICN_FRER_C_PATHS_LSB               0xau
#define ICN_FRER_C_RESET_LSB               0xdu
#define ICN_FRER_C_LDIFF_LSB               0x1du
#define ICN_FRER_C_LPERIOD_LSB             0x2du
#define ICN_FRER_C_LRESET_LSB              0x3du
#define ICN_FRER_C_W                       0x4du
#define ICN_FRER_S_TAKE_ANY_BIT            0x0u
#define ICN_FRER_S_RECOV_LSB               0x1u
#define ICN_FRER_S_HIST_LSB                0x11u
#define ICN_FRER_S_FILL_LSB                0x31u
#define ICN_FRER_S_REMAIN_LSB              0x37u
#define ICN_FRER_S_GEN_LSB                 0x47u
#define ICN_FRER_S_DIFF_LSB                0x57u
#define ICN_FRER_S_TEST_LSB                0x77u
#define ICN_FRER_S_LRST_LSB                0x87u
#define ICN_FRER_S_W                       0x97u
#define ICN_FRER_OP_FRAME                  0x0u
#define ICN_FRER_OP_TICK                   0x1u
#define ICN_FRER_OP_INIT                   0x2u
#define ICN_FRER_OP_READ                   0x3u
#define ICN_FRER_OP_WRITE                  0x4u
#define ICN_FRER_OP_CMD                    0x5u
#define ICN_FRER_FRAME_SLOT                0x0u
#define ICN_FRER_BG_SLOT                   0x3u

/* Stream filtering and policing (region 11) */
#define ICN_QCI_FILTERS                    0x80u
#define ICN_QCI_GATES                      0x10u
#define ICN_QCI_METERS                     0x40u
#define ICN_QCI_ENTRIES                    0x8u
#define ICN_QCI_COUNTERS                   0x6u
#define ICN_QCI_CNT_W                      0x20u
#define ICN_QCI_FRAME_SLOT                 0x0u
#define ICN_QCI_SW_SLOT                    0x1u
#define ICN_QCI_TAKE_SLOT                  0x1u
#define ICN_QCI_BG_SLOT                    0x3u
#define ICN_QCI_OP_FRAME                   0x0u
#define ICN_QCI_OP_INIT                    0x1u
#define ICN_QCI_OP_REFRESH                 0x2u
#define ICN_QCI_OP_MREAD                   0x3u
#define ICN_QCI_OP_MWRITE                  0x4u
#define ICN_QCI_OP_FCLEAR                  0x5u
#define ICN_QCI_OP_GCLEAR                  0x6u
#define ICN_QCI_MF_CIR                     0x0u
#define ICN_QCI_MF_CBS                     0x1u
#define ICN_QCI_MF_EIR                     0x2u
#define ICN_QCI_MF_EBS                     0x3u
#define ICN_QCI_MF_CTRL                    0x4u
#define ICN_QCI_MF_STATUS                  0x5u
#define ICN_QCI_MF_C_TOKENS                0x6u
#define ICN_QCI_MF_E_TOKENS                0x7u
#define ICN_QCI_RATE_W                     0x18u
#define ICN_QCI_BURST_W                    0x14u
#define ICN_QCI_FRAC_W                     0x10u
#define ICN_QCI_MC_CIR_LSB                 0x0u
#define ICN_QCI_MC_CBS_LSB                 0x18u
#define ICN_QCI_MC_EIR_LSB                 0x2cu
#define ICN_QCI_MC_EBS_LSB                 0x44u
#define ICN_QCI_MC_CF_BIT                  0x58u
#define ICN_QCI_MC_CM_BIT                  0x59u
#define ICN_QCI_MC_DOY_BIT                 0x5au
#define ICN_QCI_MC_MAFR_BIT                0x5bu
#define ICN_QCI_MC_W                       0x5cu
#define ICN_QCI_TOK_W                      0x24u
#define ICN_QCI_MS_C_LSB                   0x0u
#define ICN_QCI_MS_E_LSB                   0x24u
#define ICN_QCI_MS_RED_BIT                 0x48u
#define ICN_QCI_MS_W                       0x49u
#define ICN_QCI_FK_VALID_BIT               0x0u
#define ICN_QCI_FK_HANDLE_LSB              0x1u
#define ICN_QCI_FK_HWILD_BIT               0x8u
#define ICN_QCI_FK_PRI_LSB                 0x9u
#define ICN_QCI_FK_PWILD_BIT               0xcu
#define ICN_QCI_FK_W                       0xdu
#define ICN_QCI_FC_SDU_LSB                 0x0u
#define ICN_QCI_FC_GATE_LSB                0xbu
#define ICN_QCI_FC_METER_LSB               0xfu
#define ICN_QCI_FC_MEN_BIT                 0x15u
#define ICN_QCI_FC_BEN_BIT                 0x16u
#define ICN_QCI_FC_W                       0x17u
#define ICN_QCI_GE_OPEN_BIT                0x0u
#define ICN_QCI_GE_IPV_LSB                 0x1u
#define ICN_QCI_GE_IPVV_BIT                0x4u
#define ICN_QCI_GE_IVL_LSB                 0x5u
#define ICN_QCI_GE_OCT_LSB                 0x23u
#define ICN_QCI_GE_W                       0x3fu
#define ICN_QCI_OCT_W                      0x1cu
#define ICN_QCI_IVL_MIN                    0x64u
#define ICN_QCI_IVL_MAX                    0x3b9ac9ffu
#define ICN_QCI_LEAD_NS                    0x5dcu
#define ICN_QCI_REG_FILTER_SELECT          0x0u
#define ICN_QCI_REG_GATE_SELECT            0x4u
#define ICN_QCI_REG_METER_SELECT           0x8u
#define ICN_QCI_REG_FILTER_KEY             0x100u
#define ICN_QCI_REG_FILTER_CTRL            0x104u
#define ICN_QCI_REG_FILTER_STATUS          0x108u
#define ICN_QCI_REG_FILTER_COUNT           0x120u
#define ICN_QCI_REG_GATE_CTRL              0x200u
#define ICN_QCI_REG_GATE_STATUS            0x204u
#define ICN_QCI_REG_GATE_CMD               0x208u
#define ICN_QCI_REG_GATE_ERRORS            0x20cu
#define ICN_QCI_REG_ADMIN_SEC_HI           0x210u
#define ICN_QCI_REG_ADMIN_SEC_LO           0x214u
#define ICN_QCI_REG_ADMIN_NS               0x218u
#define ICN_QCI_REG_ADMIN_CYCLE            0x21cu
#define ICN_QCI_REG_ADMIN_LEN              0x220u
#define ICN_QCI_REG_OPER_SEC_HI            0x230u
#define ICN_QCI_REG_OPER_SEC_LO            0x234u
#define ICN_QCI_REG_OPER_NS                0x238u
#define ICN_QCI_REG_OPER_CYCLE             0x23cu
#define ICN_QCI_REG_OPER_LEN               0x240u
#define ICN_QCI_REG_ADMIN_ENTRY            0x280u
#define ICN_QCI_REG_OPER_ENTRY             0x300u
#define ICN_QCI_REG_METER                  0x400u

#endif /* ICN_SWITCH_REGS_H */

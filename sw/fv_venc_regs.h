/* Generated file: do not edit.
 * Generated from sw/regs/fv_venc_regs.csv by the command: python3 sw/regs/gen_regs.py
 * Edit the register description and run the command again.
 */
#ifndef FV_VENC_REGS_H
#define FV_VENC_REGS_H

#include <stdint.h>

/* PADDR width in bits; the map occupies the lowest 4 KB and every other address is unmapped */
#define FV_APB_ADDR_W                         16u
/* PRDATA and PWDATA width in bits */
#define FV_APB_DATA_W                         32u
/* Offset of the register block of channel 0 */
#define FV_CH_BASE                            0x100u
/* Distance between the register blocks of consecutive channels */
#define FV_CH_STRIDE                          0x100u
/* Value of ID.ID (ASCII FVEN) */
#define FV_ID_VALUE                           0x4656454Eu
/* Smallest non-zero CH_REG_RATE.RATE (1/256 byte per core cycle); 1 to 31 give PSLVERR */
#define FV_REG_RATE_MIN                       32u
/* Upper bound on PREADY wait states of one access while the core clock runs at least 1.6 times
 * as fast as PCLK (5 at the stated clocks); at a lower ratio the bound is WAIT_PCLK_CYCLES +
 * ceil(WAIT_CORE_CYCLES x core period / PCLK period), 11 with the core clock equal to PCLK
 */
#define FV_MAX_WAIT_STATES                    8u
/* Core periods from the end of an access's setup phase within which the core's response leaves
 * for the APB domain (wait-state bound)
 */
#define FV_WAIT_CORE_CYCLES                   8u
/* PCLK cycles of the wait-state bound after the first PCLK edge that follows the core's
 * response
 */
#define FV_WAIT_PCLK_CYCLES                   3u
#define FV_CH_OFS(ch, ofs) (FV_CH_BASE + (uint32_t)(ch) * FV_CH_STRIDE + (ofs))


/* Encodings */
/* Best-effort channel: weighted round-robin; preemptible at group boundaries */
#define FV_CLASS_BE                           0u
/* Real-time channel: earliest deadline first; never preempted */
#define FV_CLASS_RT                           1u
/* One MB row per slice */
#define FV_SLICE_ROW                          0u
/* One group (four MB rows) per slice */
#define FV_SLICE_GROUP                        1u
/* One slice per frame (real-time channels only) */
#define FV_SLICE_FRAME                        2u
/* Fixed QP: every MB uses the CH_RC_QP value of its frame type */
#define FV_RC_FIXED_QP                        0u
/* Constant bit rate: the virtual-buffer deviation moves the row QP */
#define FV_RC_CBR                             1u
/* Variable bit rate: as CBR but savings are not banked (the deviation stops at zero) */
#define FV_RC_VBR                             2u
/* Frame coded and its last slice published */
#define FV_FSTAT_OK                           0u
/* SLVERR or DECERR on a read or write of the frame; see CH_ERR_* */
#define FV_FSTAT_BUS_ERROR                    1u
/* Frame stopped by CH_ABORT */
#define FV_FSTAT_ABORTED                      2u
/* A row's CAVLC output exceeded CH_STG_SLOT_SIZE */
#define FV_FSTAT_STAGING_OVERFLOW             3u
/* Descriptor field out of range or not allowed for the channel's class */
#define FV_FSTAT_BAD_DESCRIPTOR               4u
/* Non-IDR frame dispatched while CH_STATUS.NEED_IDR was set; nothing coded */
#define FV_FSTAT_NEED_IDR                     5u
/* Non-reference real-time frame skipped: deadline passed before dispatch
 * (CH_DL_POLICY.LATE_SKIP)
 */
#define FV_FSTAT_SKIPPED_LATE                 6u
/* AXI response SLVERR captured in CH_ERR_INFO.RESP */
#define FV_RESP_SLVERR                        2u
/* AXI response DECERR captured in CH_ERR_INFO.RESP */
#define FV_RESP_DECERR                        3u

/* ID: Block identification. */
#define FV_ID_OFS                             0x000u
#define FV_ID_RESET                           0x4656454Eu
#define FV_ID_WMASK                           0x00000000u
#define FV_ID_ID_SHIFT                        0u
#define FV_ID_ID_WIDTH                        32u
#define FV_ID_ID_MASK                         0xFFFFFFFFu

/* VERSION: Register map version: the driver checks MAJOR. */
#define FV_VERSION_OFS                        0x004u
#define FV_VERSION_RESET                      0x01000000u
#define FV_VERSION_WMASK                      0x00000000u
#define FV_VERSION_MAJOR_SHIFT                24u
#define FV_VERSION_MAJOR_WIDTH                8u
#define FV_VERSION_MAJOR_MASK                 0xFF000000u
#define FV_VERSION_MINOR_SHIFT                16u
#define FV_VERSION_MINOR_WIDTH                8u
#define FV_VERSION_MINOR_MASK                 0x00FF0000u
#define FV_VERSION_PATCH_SHIFT                0u
#define FV_VERSION_PATCH_WIDTH                16u
#define FV_VERSION_PATCH_MASK                 0x0000FFFFu

/* CFG0: Configuration: channels and geometry (from the configuration parameters). */
#define FV_CFG0_OFS                           0x008u
#define FV_CFG0_RESET_MULTICAM                0x10004048u
#define FV_CFG0_RESET_SENSOR                  0x01604142u
#define FV_CFG0_WMASK                         0x00000000u
#define FV_CFG0_NUM_CH_SHIFT                  0u
#define FV_CFG0_NUM_CH_WIDTH                  4u
#define FV_CFG0_NUM_CH_MASK                   0x0000000Fu
#define FV_CFG0_FRAMES_IN_FLIGHT_SHIFT        4u
#define FV_CFG0_FRAMES_IN_FLIGHT_WIDTH        4u
#define FV_CFG0_FRAMES_IN_FLIGHT_MASK         0x000000F0u
#define FV_CFG0_ROWS_IN_TURN_SHIFT            8u
#define FV_CFG0_ROWS_IN_TURN_WIDTH            1u
#define FV_CFG0_ROWS_IN_TURN_MASK             0x00000100u
#define FV_CFG0_GROUP_ROWS_SHIFT              12u
#define FV_CFG0_GROUP_ROWS_WIDTH              4u
#define FV_CFG0_GROUP_ROWS_MASK               0x0000F000u
#define FV_CFG0_MAX_WIDTH_SHIFT               16u
#define FV_CFG0_MAX_WIDTH_WIDTH               13u
#define FV_CFG0_MAX_WIDTH_MASK                0x1FFF0000u

/* CFG1: Configuration: height and P search range. */
#define FV_CFG1_OFS                           0x00Cu
#define FV_CFG1_RESET_MULTICAM                0x40802900u
#define FV_CFG1_RESET_SENSOR                  0x08100120u
#define FV_CFG1_WMASK                         0x00000000u
#define FV_CFG1_MAX_HEIGHT_SHIFT              0u
#define FV_CFG1_MAX_HEIGHT_WIDTH              12u
#define FV_CFG1_MAX_HEIGHT_MASK               0x00000FFFu
#define FV_CFG1_GROUP_SKEW_SHIFT              12u
#define FV_CFG1_GROUP_SKEW_WIDTH              4u
#define FV_CFG1_GROUP_SKEW_MASK               0x0000F000u
#define FV_CFG1_P_SR_X_SHIFT                  16u
#define FV_CFG1_P_SR_X_WIDTH                  8u
#define FV_CFG1_P_SR_X_MASK                   0x00FF0000u
#define FV_CFG1_P_SR_Y_SHIFT                  24u
#define FV_CFG1_P_SR_Y_WIDTH                  7u
#define FV_CFG1_P_SR_Y_MASK                   0x7F000000u

/* CFG2: Configuration: B search range and search parallelism. */
#define FV_CFG2_OFS                           0x010u
#define FV_CFG2_RESET_MULTICAM                0x10102040u
#define FV_CFG2_RESET_SENSOR                  0x04040408u
#define FV_CFG2_WMASK                         0x00000000u
#define FV_CFG2_B_SR_X_SHIFT                  0u
#define FV_CFG2_B_SR_X_WIDTH                  8u
#define FV_CFG2_B_SR_X_MASK                   0x000000FFu
#define FV_CFG2_B_SR_Y_SHIFT                  8u
#define FV_CFG2_B_SR_Y_WIDTH                  7u
#define FV_CFG2_B_SR_Y_MASK                   0x00007F00u
#define FV_CFG2_IME_CAND_SHIFT                16u
#define FV_CFG2_IME_CAND_WIDTH                5u
#define FV_CFG2_IME_CAND_MASK                 0x001F0000u
#define FV_CFG2_RFC_BANKS_SHIFT               24u
#define FV_CFG2_RFC_BANKS_WIDTH               5u
#define FV_CFG2_RFC_BANKS_MASK                0x1F000000u

/* CFG3: Configuration: AXI master. */
#define FV_CFG3_OFS                           0x014u
#define FV_CFG3_RESET_MULTICAM                0x10202880u
#define FV_CFG3_RESET_SENSOR                  0x04042840u
#define FV_CFG3_WMASK                         0x00000000u
#define FV_CFG3_AXI_DATA_W_SHIFT              0u
#define FV_CFG3_AXI_DATA_W_WIDTH              8u
#define FV_CFG3_AXI_DATA_W_MASK               0x000000FFu
#define FV_CFG3_AXI_ADDR_W_SHIFT              8u
#define FV_CFG3_AXI_ADDR_W_WIDTH              6u
#define FV_CFG3_AXI_ADDR_W_MASK               0x00003F00u
#define FV_CFG3_MAX_RD_OUT_SHIFT              16u
#define FV_CFG3_MAX_RD_OUT_WIDTH              6u
#define FV_CFG3_MAX_RD_OUT_MASK               0x003F0000u
#define FV_CFG3_MAX_WR_OUT_SHIFT              24u
#define FV_CFG3_MAX_WR_OUT_WIDTH              5u
#define FV_CFG3_MAX_WR_OUT_MASK               0x1F000000u

/* CFG4: Configuration: reference store. */
#define FV_CFG4_OFS                           0x018u
#define FV_CFG4_RESET_MULTICAM                0x00000080u
#define FV_CFG4_RESET_SENSOR                  0x00000008u
#define FV_CFG4_WMASK                         0x00000000u
#define FV_CFG4_BELT_KB_SHIFT                 0u
#define FV_CFG4_BELT_KB_WIDTH                 9u
#define FV_CFG4_BELT_KB_MASK                  0x000001FFu

/* CTRL: Global control. */
#define FV_CTRL_OFS                           0x020u
#define FV_CTRL_RESET                         0x00000004u
#define FV_CTRL_WMASK                         0x00000107u
#define FV_CTRL_EN_SHIFT                      0u
#define FV_CTRL_EN_WIDTH                      1u
#define FV_CTRL_EN_MASK                       0x00000001u
#define FV_CTRL_IRQ_EN_SHIFT                  1u
#define FV_CTRL_IRQ_EN_WIDTH                  1u
#define FV_CTRL_IRQ_EN_MASK                   0x00000002u
#define FV_CTRL_FME_EN_SHIFT                  2u
#define FV_CTRL_FME_EN_WIDTH                  1u
#define FV_CTRL_FME_EN_MASK                   0x00000004u
#define FV_CTRL_SOFT_RST_SHIFT                8u
#define FV_CTRL_SOFT_RST_WIDTH                1u
#define FV_CTRL_SOFT_RST_MASK                 0x00000100u

/* GSTATUS: Global status. */
#define FV_GSTATUS_OFS                        0x024u
#define FV_GSTATUS_RESET                      0x00000001u
#define FV_GSTATUS_WMASK                      0x00000000u
#define FV_GSTATUS_IDLE_SHIFT                 0u
#define FV_GSTATUS_IDLE_WIDTH                 1u
#define FV_GSTATUS_IDLE_MASK                  0x00000001u

/* TIMER: Deadline timer: free-running tick counter in the core domain. */
#define FV_TIMER_OFS                          0x028u
#define FV_TIMER_RESET                        0x00000000u
#define FV_TIMER_WMASK                        0x00000000u
#define FV_TIMER_TICK_SHIFT                   0u
#define FV_TIMER_TICK_WIDTH                   32u
#define FV_TIMER_TICK_MASK                    0xFFFFFFFFu

/* TIMER_PRESCALE: Deadline timer prescaler. */
#define FV_TIMER_PRESCALE_OFS                 0x02Cu
#define FV_TIMER_PRESCALE_RESET               0x000001F3u
#define FV_TIMER_PRESCALE_WMASK               0x0000FFFFu
#define FV_TIMER_PRESCALE_DIV_SHIFT           0u
#define FV_TIMER_PRESCALE_DIV_WIDTH           16u
#define FV_TIMER_PRESCALE_DIV_MASK            0x0000FFFFu

/* IRQ_SUMMARY: Interrupt summary; bits of channels not present read zero. */
#define FV_IRQ_SUMMARY_OFS                    0x030u
#define FV_IRQ_SUMMARY_RESET                  0x00000000u
#define FV_IRQ_SUMMARY_WMASK                  0x00000000u
#define FV_IRQ_SUMMARY_PEND_SHIFT             0u
#define FV_IRQ_SUMMARY_PEND_WIDTH             8u
#define FV_IRQ_SUMMARY_PEND_MASK              0x000000FFu
#define FV_IRQ_SUMMARY_RAW_SHIFT              16u
#define FV_IRQ_SUMMARY_RAW_WIDTH              8u
#define FV_IRQ_SUMMARY_RAW_MASK               0x00FF0000u

/* CH_CTRL: Channel control. Offset inside a channel block. */
#define FV_CH_CTRL_OFS                        0x000u
#define FV_CH_CTRL_RESET                      0x00000000u
#define FV_CH_CTRL_WMASK                      0x00000001u
#define FV_CH_CTRL_EN_SHIFT                   0u
#define FV_CH_CTRL_EN_WIDTH                   1u
#define FV_CH_CTRL_EN_MASK                    0x00000001u

/* CH_STATUS: Channel status. Offset inside a channel block. */
#define FV_CH_STATUS_OFS                      0x004u
#define FV_CH_STATUS_RESET                    0x0000000Au
#define FV_CH_STATUS_WMASK                    0x00000000u
#define FV_CH_STATUS_BUSY_SHIFT               0u
#define FV_CH_STATUS_BUSY_WIDTH               1u
#define FV_CH_STATUS_BUSY_MASK                0x00000001u
#define FV_CH_STATUS_NEED_IDR_SHIFT           1u
#define FV_CH_STATUS_NEED_IDR_WIDTH           1u
#define FV_CH_STATUS_NEED_IDR_MASK            0x00000002u
#define FV_CH_STATUS_RING_STALL_SHIFT         2u
#define FV_CH_STATUS_RING_STALL_WIDTH         1u
#define FV_CH_STATUS_RING_STALL_MASK          0x00000004u
#define FV_CH_STATUS_DESC_EMPTY_SHIFT         3u
#define FV_CH_STATUS_DESC_EMPTY_WIDTH         1u
#define FV_CH_STATUS_DESC_EMPTY_MASK          0x00000008u
#define FV_CH_STATUS_PREEMPTED_SHIFT          4u
#define FV_CH_STATUS_PREEMPTED_WIDTH          1u
#define FV_CH_STATUS_PREEMPTED_MASK           0x00000010u
#define FV_CH_STATUS_LAST_STATUS_SHIFT        8u
#define FV_CH_STATUS_LAST_STATUS_WIDTH        8u
#define FV_CH_STATUS_LAST_STATUS_MASK         0x0000FF00u
#define FV_CH_STATUS_LAST_DESC_SHIFT          16u
#define FV_CH_STATUS_LAST_DESC_WIDTH          16u
#define FV_CH_STATUS_LAST_DESC_MASK           0xFFFF0000u

/* CH_ABORT: Channel abort. Offset inside a channel block. */
#define FV_CH_ABORT_OFS                       0x008u
#define FV_CH_ABORT_RESET                     0x00000000u
#define FV_CH_ABORT_WMASK                     0x00000001u
#define FV_CH_ABORT_ABORT_SHIFT               0u
#define FV_CH_ABORT_ABORT_WIDTH               1u
#define FV_CH_ABORT_ABORT_MASK                0x00000001u

/* CH_CLASS: Scheduling class. Offset inside a channel block. */
#define FV_CH_CLASS_OFS                       0x00Cu
#define FV_CH_CLASS_RESET                     0x00000000u
#define FV_CH_CLASS_WMASK                     0x00000001u
#define FV_CH_CLASS_CLASS_SHIFT               0u
#define FV_CH_CLASS_CLASS_WIDTH               1u
#define FV_CH_CLASS_CLASS_MASK                0x00000001u
#define FV_CH_CLASS_CLASS_MIN                 (0)
#define FV_CH_CLASS_CLASS_MAX                 (1)

/* CH_DL_POLICY: Deadline policy of a real-time channel. Offset inside a channel block. */
#define FV_CH_DL_POLICY_OFS                   0x010u
#define FV_CH_DL_POLICY_RESET                 0x00000000u
#define FV_CH_DL_POLICY_WMASK                 0x00000001u
#define FV_CH_DL_POLICY_LATE_SKIP_SHIFT       0u
#define FV_CH_DL_POLICY_LATE_SKIP_WIDTH       1u
#define FV_CH_DL_POLICY_LATE_SKIP_MASK        0x00000001u

/* CH_WRR_WEIGHT: Weighted round-robin weight of a best-effort channel. Offset inside a channel
 * block.
 */
#define FV_CH_WRR_WEIGHT_OFS                  0x014u
#define FV_CH_WRR_WEIGHT_RESET                0x00000001u
#define FV_CH_WRR_WEIGHT_WMASK                0x000000FFu
#define FV_CH_WRR_WEIGHT_QUANTUM_SHIFT        0u
#define FV_CH_WRR_WEIGHT_QUANTUM_WIDTH        8u
#define FV_CH_WRR_WEIGHT_QUANTUM_MASK         0x000000FFu
#define FV_CH_WRR_WEIGHT_QUANTUM_MIN          (1)
#define FV_CH_WRR_WEIGHT_QUANTUM_MAX          (255)

/* CH_QOS: AXI QoS. Offset inside a channel block. */
#define FV_CH_QOS_OFS                         0x018u
#define FV_CH_QOS_RESET                       0x00000000u
#define FV_CH_QOS_WMASK                       0x0000000Fu
#define FV_CH_QOS_AXQOS_SHIFT                 0u
#define FV_CH_QOS_AXQOS_WIDTH                 4u
#define FV_CH_QOS_AXQOS_MASK                  0x0000000Fu

/* CH_DESC_BASE_LO: Descriptor ring base, address bits 31:0 (128-byte aligned, the descriptor
 * size). Offset inside a channel block.
 */
#define FV_CH_DESC_BASE_LO_OFS                0x020u
#define FV_CH_DESC_BASE_LO_RESET              0x00000000u
#define FV_CH_DESC_BASE_LO_WMASK              0xFFFFFF80u
#define FV_CH_DESC_BASE_LO_ADDR_SHIFT         7u
#define FV_CH_DESC_BASE_LO_ADDR_WIDTH         25u
#define FV_CH_DESC_BASE_LO_ADDR_MASK          0xFFFFFF80u

/* CH_DESC_BASE_HI: Descriptor ring base, address bits 39:32. Offset inside a channel block. */
#define FV_CH_DESC_BASE_HI_OFS                0x024u
#define FV_CH_DESC_BASE_HI_RESET              0x00000000u
#define FV_CH_DESC_BASE_HI_WMASK              0x000000FFu
#define FV_CH_DESC_BASE_HI_ADDR_SHIFT         0u
#define FV_CH_DESC_BASE_HI_ADDR_WIDTH         8u
#define FV_CH_DESC_BASE_HI_ADDR_MASK          0x000000FFu

/* CH_DESC_SIZE: Descriptor ring size; a write clears CH_DESC_HEAD and CH_DESC_TAIL. Offset
 * inside a channel block.
 */
#define FV_CH_DESC_SIZE_OFS                   0x028u
#define FV_CH_DESC_SIZE_RESET                 0x00000000u
#define FV_CH_DESC_SIZE_WMASK                 0x0000FFFFu
#define FV_CH_DESC_SIZE_ENTRIES_SHIFT         0u
#define FV_CH_DESC_SIZE_ENTRIES_WIDTH         16u
#define FV_CH_DESC_SIZE_ENTRIES_MASK          0x0000FFFFu

/* CH_DESC_HEAD: Descriptor ring head: the doorbell. Offset inside a channel block. */
#define FV_CH_DESC_HEAD_OFS                   0x02Cu
#define FV_CH_DESC_HEAD_RESET                 0x00000000u
#define FV_CH_DESC_HEAD_WMASK                 0x0000FFFFu
#define FV_CH_DESC_HEAD_HEAD_SHIFT            0u
#define FV_CH_DESC_HEAD_HEAD_WIDTH            16u
#define FV_CH_DESC_HEAD_HEAD_MASK             0x0000FFFFu

/* CH_DESC_TAIL: Descriptor ring tail. Offset inside a channel block. */
#define FV_CH_DESC_TAIL_OFS                   0x030u
#define FV_CH_DESC_TAIL_RESET                 0x00000000u
#define FV_CH_DESC_TAIL_WMASK                 0x00000000u
#define FV_CH_DESC_TAIL_TAIL_SHIFT            0u
#define FV_CH_DESC_TAIL_TAIL_WIDTH            16u
#define FV_CH_DESC_TAIL_TAIL_MASK             0x0000FFFFu

/* CH_STG_BASE_LO: Row staging area base, address bits 31:0 (256-byte aligned). Offset inside a
 * channel block.
 */
#define FV_CH_STG_BASE_LO_OFS                 0x034u
#define FV_CH_STG_BASE_LO_RESET               0x00000000u
#define FV_CH_STG_BASE_LO_WMASK               0xFFFFFF00u
#define FV_CH_STG_BASE_LO_ADDR_SHIFT          8u
#define FV_CH_STG_BASE_LO_ADDR_WIDTH          24u
#define FV_CH_STG_BASE_LO_ADDR_MASK           0xFFFFFF00u

/* CH_STG_BASE_HI: Row staging area base, address bits 39:32. Offset inside a channel block. */
#define FV_CH_STG_BASE_HI_OFS                 0x038u
#define FV_CH_STG_BASE_HI_RESET               0x00000000u
#define FV_CH_STG_BASE_HI_WMASK               0x000000FFu
#define FV_CH_STG_BASE_HI_ADDR_SHIFT          0u
#define FV_CH_STG_BASE_HI_ADDR_WIDTH          8u
#define FV_CH_STG_BASE_HI_ADDR_MASK           0x000000FFu

/* CH_STG_SLOT_SIZE: Row staging slot size. Offset inside a channel block. */
#define FV_CH_STG_SLOT_SIZE_OFS               0x03Cu
#define FV_CH_STG_SLOT_SIZE_RESET             0x00000000u
#define FV_CH_STG_SLOT_SIZE_WMASK             0x000FFF00u
#define FV_CH_STG_SLOT_SIZE_BYTES_SHIFT       8u
#define FV_CH_STG_SLOT_SIZE_BYTES_WIDTH       12u
#define FV_CH_STG_SLOT_SIZE_BYTES_MASK        0x000FFF00u

/* CH_STG_SLOT_CNT: Row staging slot count. Offset inside a channel block. */
#define FV_CH_STG_SLOT_CNT_OFS                0x040u
#define FV_CH_STG_SLOT_CNT_RESET              0x00000000u
#define FV_CH_STG_SLOT_CNT_WMASK              0x0000001Fu
#define FV_CH_STG_SLOT_CNT_COUNT_SHIFT        0u
#define FV_CH_STG_SLOT_CNT_COUNT_WIDTH        5u
#define FV_CH_STG_SLOT_CNT_COUNT_MASK         0x0000001Fu

/* CH_SAVE_BASE_LO: Context save area base, address bits 31:0 (256-byte aligned). Offset inside
 * a channel block.
 */
#define FV_CH_SAVE_BASE_LO_OFS                0x044u
#define FV_CH_SAVE_BASE_LO_RESET              0x00000000u
#define FV_CH_SAVE_BASE_LO_WMASK              0xFFFFFF00u
#define FV_CH_SAVE_BASE_LO_ADDR_SHIFT         8u
#define FV_CH_SAVE_BASE_LO_ADDR_WIDTH         24u
#define FV_CH_SAVE_BASE_LO_ADDR_MASK          0xFFFFFF00u

/* CH_SAVE_BASE_HI: Context save area base, address bits 39:32. Offset inside a channel block. */
#define FV_CH_SAVE_BASE_HI_OFS                0x048u
#define FV_CH_SAVE_BASE_HI_RESET              0x00000000u
#define FV_CH_SAVE_BASE_HI_WMASK              0x000000FFu
#define FV_CH_SAVE_BASE_HI_ADDR_SHIFT         0u
#define FV_CH_SAVE_BASE_HI_ADDR_WIDTH         8u
#define FV_CH_SAVE_BASE_HI_ADDR_MASK          0x000000FFu

/* CH_BS_BASE_LO: Bitstream ring base, address bits 31:0 (256-byte aligned). Offset inside a
 * channel block.
 */
#define FV_CH_BS_BASE_LO_OFS                  0x050u
#define FV_CH_BS_BASE_LO_RESET                0x00000000u
#define FV_CH_BS_BASE_LO_WMASK                0xFFFFFF00u
#define FV_CH_BS_BASE_LO_ADDR_SHIFT           8u
#define FV_CH_BS_BASE_LO_ADDR_WIDTH           24u
#define FV_CH_BS_BASE_LO_ADDR_MASK            0xFFFFFF00u

/* CH_BS_BASE_HI: Bitstream ring base, address bits 39:32. Offset inside a channel block. */
#define FV_CH_BS_BASE_HI_OFS                  0x054u
#define FV_CH_BS_BASE_HI_RESET                0x00000000u
#define FV_CH_BS_BASE_HI_WMASK                0x000000FFu
#define FV_CH_BS_BASE_HI_ADDR_SHIFT           0u
#define FV_CH_BS_BASE_HI_ADDR_WIDTH           8u
#define FV_CH_BS_BASE_HI_ADDR_MASK            0x000000FFu

/* CH_BS_SIZE: Bitstream ring size; a write clears CH_BS_WR_PTR and CH_BS_RD_PTR. Offset inside
 * a channel block.
 */
#define FV_CH_BS_SIZE_OFS                     0x058u
#define FV_CH_BS_SIZE_RESET                   0x00000000u
#define FV_CH_BS_SIZE_WMASK                   0x0FFFFF00u
#define FV_CH_BS_SIZE_BYTES_SHIFT             8u
#define FV_CH_BS_SIZE_BYTES_WIDTH             20u
#define FV_CH_BS_SIZE_BYTES_MASK              0x0FFFFF00u

/* CH_BS_WR_PTR: Bitstream ring write pointer (hardware). Offset inside a channel block. */
#define FV_CH_BS_WR_PTR_OFS                   0x05Cu
#define FV_CH_BS_WR_PTR_RESET                 0x00000000u
#define FV_CH_BS_WR_PTR_WMASK                 0x00000000u
#define FV_CH_BS_WR_PTR_PTR_SHIFT             0u
#define FV_CH_BS_WR_PTR_PTR_WIDTH             28u
#define FV_CH_BS_WR_PTR_PTR_MASK              0x0FFFFFFFu

/* CH_BS_RD_PTR: Bitstream ring read pointer (software). Offset inside a channel block. */
#define FV_CH_BS_RD_PTR_OFS                   0x060u
#define FV_CH_BS_RD_PTR_RESET                 0x00000000u
#define FV_CH_BS_RD_PTR_WMASK                 0x0FFFFFFFu
#define FV_CH_BS_RD_PTR_PTR_SHIFT             0u
#define FV_CH_BS_RD_PTR_PTR_WIDTH             28u
#define FV_CH_BS_RD_PTR_PTR_MASK              0x0FFFFFFFu

/* CH_STREAM: Stream parameters (SPS and PPS fields sampled at each frame that writes SPS and
 * PPS; SLICE_H sampled at each frame). Offset inside a channel block.
 */
#define FV_CH_STREAM_OFS                      0x064u
#define FV_CH_STREAM_RESET                    0x00000033u
#define FV_CH_STREAM_WMASK                    0x00031FFFu
#define FV_CH_STREAM_LEVEL_IDC_SHIFT          0u
#define FV_CH_STREAM_LEVEL_IDC_WIDTH          8u
#define FV_CH_STREAM_LEVEL_IDC_MASK           0x000000FFu
#define FV_CH_STREAM_CHROMA_QP_OFS_SHIFT      8u
#define FV_CH_STREAM_CHROMA_QP_OFS_WIDTH      5u
#define FV_CH_STREAM_CHROMA_QP_OFS_MASK       0x00001F00u
#define FV_CH_STREAM_CHROMA_QP_OFS_MIN        (-12)
#define FV_CH_STREAM_CHROMA_QP_OFS_MAX        (12)
#define FV_CH_STREAM_SLICE_H_SHIFT            16u
#define FV_CH_STREAM_SLICE_H_WIDTH            2u
#define FV_CH_STREAM_SLICE_H_MASK             0x00030000u
#define FV_CH_STREAM_SLICE_H_MIN              (0)
#define FV_CH_STREAM_SLICE_H_MAX              (2)

/* CH_REG_RATE: Token-bucket regulator rate. Offset inside a channel block. */
#define FV_CH_REG_RATE_OFS                    0x070u
#define FV_CH_REG_RATE_RESET                  0x00000000u
#define FV_CH_REG_RATE_WMASK                  0x0000FFFFu
#define FV_CH_REG_RATE_RATE_SHIFT             0u
#define FV_CH_REG_RATE_RATE_WIDTH             16u
#define FV_CH_REG_RATE_RATE_MASK              0x0000FFFFu

/* CH_REG_DEPTH: Token-bucket regulator depth. Offset inside a channel block. */
#define FV_CH_REG_DEPTH_OFS                   0x074u
#define FV_CH_REG_DEPTH_RESET                 0x00001000u
#define FV_CH_REG_DEPTH_WMASK                 0x00FFFFFFu
#define FV_CH_REG_DEPTH_DEPTH_SHIFT           0u
#define FV_CH_REG_DEPTH_DEPTH_WIDTH           24u
#define FV_CH_REG_DEPTH_DEPTH_MASK            0x00FFFFFFu

/* CH_RC_MODE: Rate-control mode (doc/algorithms-coding.rst, rate control; sampled at each
 * frame's first MB dispatch). Offset inside a channel block.
 */
#define FV_CH_RC_MODE_OFS                     0x080u
#define FV_CH_RC_MODE_RESET                   0x00000000u
#define FV_CH_RC_MODE_WMASK                   0x00000003u
#define FV_CH_RC_MODE_MODE_SHIFT              0u
#define FV_CH_RC_MODE_MODE_WIDTH              2u
#define FV_CH_RC_MODE_MODE_MASK               0x00000003u
#define FV_CH_RC_MODE_MODE_MIN                (0)
#define FV_CH_RC_MODE_MODE_MAX                (2)

/* CH_RC_QP: Nominal QP per frame type: the fixed QP, and the QP at zero buffer deviation.
 * Offset inside a channel block.
 */
#define FV_CH_RC_QP_OFS                       0x084u
#define FV_CH_RC_QP_RESET                     0x001C1A1Au
#define FV_CH_RC_QP_WMASK                     0x003F3F3Fu
#define FV_CH_RC_QP_QP_I_SHIFT                0u
#define FV_CH_RC_QP_QP_I_WIDTH                6u
#define FV_CH_RC_QP_QP_I_MASK                 0x0000003Fu
#define FV_CH_RC_QP_QP_I_MIN                  (0)
#define FV_CH_RC_QP_QP_I_MAX                  (51)
#define FV_CH_RC_QP_QP_P_SHIFT                8u
#define FV_CH_RC_QP_QP_P_WIDTH                6u
#define FV_CH_RC_QP_QP_P_MASK                 0x00003F00u
#define FV_CH_RC_QP_QP_P_MIN                  (0)
#define FV_CH_RC_QP_QP_P_MAX                  (51)
#define FV_CH_RC_QP_QP_B_SHIFT                16u
#define FV_CH_RC_QP_QP_B_WIDTH                6u
#define FV_CH_RC_QP_QP_B_MASK                 0x003F0000u
#define FV_CH_RC_QP_QP_B_MIN                  (0)
#define FV_CH_RC_QP_QP_B_MAX                  (51)

/* CH_RC_QP_LIMIT: QP clamp and row step (CBR and VBR). Offset inside a channel block. */
#define FV_CH_RC_QP_LIMIT_OFS                 0x088u
#define FV_CH_RC_QP_LIMIT_RESET               0x00023300u
#define FV_CH_RC_QP_LIMIT_WMASK               0x000F3F3Fu
#define FV_CH_RC_QP_LIMIT_QP_MIN_SHIFT        0u
#define FV_CH_RC_QP_LIMIT_QP_MIN_WIDTH        6u
#define FV_CH_RC_QP_LIMIT_QP_MIN_MASK         0x0000003Fu
#define FV_CH_RC_QP_LIMIT_QP_MIN_MIN          (0)
#define FV_CH_RC_QP_LIMIT_QP_MIN_MAX          (51)
#define FV_CH_RC_QP_LIMIT_QP_MAX_SHIFT        8u
#define FV_CH_RC_QP_LIMIT_QP_MAX_WIDTH        6u
#define FV_CH_RC_QP_LIMIT_QP_MAX_MASK         0x00003F00u
#define FV_CH_RC_QP_LIMIT_QP_MAX_MIN          (0)
#define FV_CH_RC_QP_LIMIT_QP_MAX_MAX          (51)
#define FV_CH_RC_QP_LIMIT_DQP_ROW_SHIFT       16u
#define FV_CH_RC_QP_LIMIT_DQP_ROW_WIDTH       4u
#define FV_CH_RC_QP_LIMIT_DQP_ROW_MASK        0x000F0000u
#define FV_CH_RC_QP_LIMIT_DQP_ROW_MIN         (0)
#define FV_CH_RC_QP_LIMIT_DQP_ROW_MAX         (12)

/* CH_RC_TGT_MB_I: Target bits per MB of I frames. Offset inside a channel block. */
#define FV_CH_RC_TGT_MB_I_OFS                 0x08Cu
#define FV_CH_RC_TGT_MB_I_RESET               0x00000000u
#define FV_CH_RC_TGT_MB_I_WMASK               0x00FFFFFFu
#define FV_CH_RC_TGT_MB_I_BITS_SHIFT          0u
#define FV_CH_RC_TGT_MB_I_BITS_WIDTH          24u
#define FV_CH_RC_TGT_MB_I_BITS_MASK           0x00FFFFFFu

/* CH_RC_TGT_MB_P: Target bits per MB of P frames. Offset inside a channel block. */
#define FV_CH_RC_TGT_MB_P_OFS                 0x090u
#define FV_CH_RC_TGT_MB_P_RESET               0x00000000u
#define FV_CH_RC_TGT_MB_P_WMASK               0x00FFFFFFu
#define FV_CH_RC_TGT_MB_P_BITS_SHIFT          0u
#define FV_CH_RC_TGT_MB_P_BITS_WIDTH          24u
#define FV_CH_RC_TGT_MB_P_BITS_MASK           0x00FFFFFFu

/* CH_RC_TGT_MB_B: Target bits per MB of B frames. Offset inside a channel block. */
#define FV_CH_RC_TGT_MB_B_OFS                 0x094u
#define FV_CH_RC_TGT_MB_B_RESET               0x00000000u
#define FV_CH_RC_TGT_MB_B_WMASK               0x00FFFFFFu
#define FV_CH_RC_TGT_MB_B_BITS_SHIFT          0u
#define FV_CH_RC_TGT_MB_B_BITS_WIDTH          24u
#define FV_CH_RC_TGT_MB_B_BITS_MASK           0x00FFFFFFu

/* CH_RC_GAIN: Rate-control gain. Offset inside a channel block. */
#define FV_CH_RC_GAIN_OFS                     0x098u
#define FV_CH_RC_GAIN_RESET                   0x00000000u
#define FV_CH_RC_GAIN_WMASK                   0x00FFFFFFu
#define FV_CH_RC_GAIN_GAIN_SHIFT              0u
#define FV_CH_RC_GAIN_GAIN_WIDTH              24u
#define FV_CH_RC_GAIN_GAIN_MASK               0x00FFFFFFu

/* CH_ERR_ADDR_LO: First bus error: address bits 31:0. Offset inside a channel block. */
#define FV_CH_ERR_ADDR_LO_OFS                 0x0A0u
#define FV_CH_ERR_ADDR_LO_RESET               0x00000000u
#define FV_CH_ERR_ADDR_LO_WMASK               0x00000000u
#define FV_CH_ERR_ADDR_LO_ADDR_SHIFT          0u
#define FV_CH_ERR_ADDR_LO_ADDR_WIDTH          32u
#define FV_CH_ERR_ADDR_LO_ADDR_MASK           0xFFFFFFFFu

/* CH_ERR_ADDR_HI: First bus error: address bits 39:32. Offset inside a channel block. */
#define FV_CH_ERR_ADDR_HI_OFS                 0x0A4u
#define FV_CH_ERR_ADDR_HI_RESET               0x00000000u
#define FV_CH_ERR_ADDR_HI_WMASK               0x00000000u
#define FV_CH_ERR_ADDR_HI_ADDR_SHIFT          0u
#define FV_CH_ERR_ADDR_HI_ADDR_WIDTH          8u
#define FV_CH_ERR_ADDR_HI_ADDR_MASK           0x000000FFu

/* CH_ERR_INFO: First bus error: client and response. Offset inside a channel block. */
#define FV_CH_ERR_INFO_OFS                    0x0A8u
#define FV_CH_ERR_INFO_RESET                  0x00000000u
#define FV_CH_ERR_INFO_WMASK                  0x80000000u
#define FV_CH_ERR_INFO_CLIENT_SHIFT           0u
#define FV_CH_ERR_INFO_CLIENT_WIDTH           4u
#define FV_CH_ERR_INFO_CLIENT_MASK            0x0000000Fu
#define FV_CH_ERR_INFO_RESP_SHIFT             8u
#define FV_CH_ERR_INFO_RESP_WIDTH             2u
#define FV_CH_ERR_INFO_RESP_MASK              0x00000300u
#define FV_CH_ERR_INFO_WRITE_SHIFT            12u
#define FV_CH_ERR_INFO_WRITE_WIDTH            1u
#define FV_CH_ERR_INFO_WRITE_MASK             0x00001000u
#define FV_CH_ERR_INFO_VALID_SHIFT            31u
#define FV_CH_ERR_INFO_VALID_WIDTH            1u
#define FV_CH_ERR_INFO_VALID_MASK             0x80000000u

/* CH_REF_BYTES: Reference traffic of the last completed frame. Offset inside a channel block. */
#define FV_CH_REF_BYTES_OFS                   0x0ACu
#define FV_CH_REF_BYTES_RESET                 0x00000000u
#define FV_CH_REF_BYTES_WMASK                 0x00000000u
#define FV_CH_REF_BYTES_BYTES_SHIFT           0u
#define FV_CH_REF_BYTES_BYTES_WIDTH           32u
#define FV_CH_REF_BYTES_BYTES_MASK            0xFFFFFFFFu

/* CH_DL_MISS: Deadline misses. Offset inside a channel block. */
#define FV_CH_DL_MISS_OFS                     0x0B0u
#define FV_CH_DL_MISS_RESET                   0x00000000u
#define FV_CH_DL_MISS_WMASK                   0x00000000u
#define FV_CH_DL_MISS_COUNT_SHIFT             0u
#define FV_CH_DL_MISS_COUNT_WIDTH             16u
#define FV_CH_DL_MISS_COUNT_MASK              0x0000FFFFu

/* CH_INT_STATUS: Interrupt status per cause. Offset inside a channel block. */
#define FV_CH_INT_STATUS_OFS                  0x0C0u
#define FV_CH_INT_STATUS_RESET                0x00000000u
#define FV_CH_INT_STATUS_WMASK                0x0000003Fu
#define FV_CH_INT_STATUS_SLICE_DONE_SHIFT     0u
#define FV_CH_INT_STATUS_SLICE_DONE_WIDTH     1u
#define FV_CH_INT_STATUS_SLICE_DONE_MASK      0x00000001u
#define FV_CH_INT_STATUS_FRAME_DONE_SHIFT     1u
#define FV_CH_INT_STATUS_FRAME_DONE_WIDTH     1u
#define FV_CH_INT_STATUS_FRAME_DONE_MASK      0x00000002u
#define FV_CH_INT_STATUS_FRAME_ERR_SHIFT      2u
#define FV_CH_INT_STATUS_FRAME_ERR_WIDTH      1u
#define FV_CH_INT_STATUS_FRAME_ERR_MASK       0x00000004u
#define FV_CH_INT_STATUS_ABORT_DONE_SHIFT     3u
#define FV_CH_INT_STATUS_ABORT_DONE_WIDTH     1u
#define FV_CH_INT_STATUS_ABORT_DONE_MASK      0x00000008u
#define FV_CH_INT_STATUS_RING_STALL_SHIFT     4u
#define FV_CH_INT_STATUS_RING_STALL_WIDTH     1u
#define FV_CH_INT_STATUS_RING_STALL_MASK      0x00000010u
#define FV_CH_INT_STATUS_DESC_EMPTY_SHIFT     5u
#define FV_CH_INT_STATUS_DESC_EMPTY_WIDTH     1u
#define FV_CH_INT_STATUS_DESC_EMPTY_MASK      0x00000020u

/* CH_INT_ENABLE: Interrupt enable per cause. Offset inside a channel block. */
#define FV_CH_INT_ENABLE_OFS                  0x0C4u
#define FV_CH_INT_ENABLE_RESET                0x00000000u
#define FV_CH_INT_ENABLE_WMASK                0x0000003Fu
#define FV_CH_INT_ENABLE_SLICE_DONE_SHIFT     0u
#define FV_CH_INT_ENABLE_SLICE_DONE_WIDTH     1u
#define FV_CH_INT_ENABLE_SLICE_DONE_MASK      0x00000001u
#define FV_CH_INT_ENABLE_FRAME_DONE_SHIFT     1u
#define FV_CH_INT_ENABLE_FRAME_DONE_WIDTH     1u
#define FV_CH_INT_ENABLE_FRAME_DONE_MASK      0x00000002u
#define FV_CH_INT_ENABLE_FRAME_ERR_SHIFT      2u
#define FV_CH_INT_ENABLE_FRAME_ERR_WIDTH      1u
#define FV_CH_INT_ENABLE_FRAME_ERR_MASK       0x00000004u
#define FV_CH_INT_ENABLE_ABORT_DONE_SHIFT     3u
#define FV_CH_INT_ENABLE_ABORT_DONE_WIDTH     1u
#define FV_CH_INT_ENABLE_ABORT_DONE_MASK      0x00000008u
#define FV_CH_INT_ENABLE_RING_STALL_SHIFT     4u
#define FV_CH_INT_ENABLE_RING_STALL_WIDTH     1u
#define FV_CH_INT_ENABLE_RING_STALL_MASK      0x00000010u
#define FV_CH_INT_ENABLE_DESC_EMPTY_SHIFT     5u
#define FV_CH_INT_ENABLE_DESC_EMPTY_WIDTH     1u
#define FV_CH_INT_ENABLE_DESC_EMPTY_MASK      0x00000020u

/* CH_INT_SET: Interrupt test: write 1 sets the cause in CH_INT_STATUS; reads zero. Offset
 * inside a channel block.
 */
#define FV_CH_INT_SET_OFS                     0x0C8u
#define FV_CH_INT_SET_RESET                   0x00000000u
#define FV_CH_INT_SET_WMASK                   0x0000003Fu
#define FV_CH_INT_SET_SLICE_DONE_SHIFT        0u
#define FV_CH_INT_SET_SLICE_DONE_WIDTH        1u
#define FV_CH_INT_SET_SLICE_DONE_MASK         0x00000001u
#define FV_CH_INT_SET_FRAME_DONE_SHIFT        1u
#define FV_CH_INT_SET_FRAME_DONE_WIDTH        1u
#define FV_CH_INT_SET_FRAME_DONE_MASK         0x00000002u
#define FV_CH_INT_SET_FRAME_ERR_SHIFT         2u
#define FV_CH_INT_SET_FRAME_ERR_WIDTH         1u
#define FV_CH_INT_SET_FRAME_ERR_MASK          0x00000004u
#define FV_CH_INT_SET_ABORT_DONE_SHIFT        3u
#define FV_CH_INT_SET_ABORT_DONE_WIDTH        1u
#define FV_CH_INT_SET_ABORT_DONE_MASK         0x00000008u
#define FV_CH_INT_SET_RING_STALL_SHIFT        4u
#define FV_CH_INT_SET_RING_STALL_WIDTH        1u
#define FV_CH_INT_SET_RING_STALL_MASK         0x00000010u
#define FV_CH_INT_SET_DESC_EMPTY_SHIFT        5u
#define FV_CH_INT_SET_DESC_EMPTY_WIDTH        1u
#define FV_CH_INT_SET_DESC_EMPTY_MASK         0x00000020u

#endif /* FV_VENC_REGS_H */

/* Valetudinary-RX register map */
#ifndef VRX_REGS_H
#define VRX_REGS_H

/* Global registers */
#define VRX_ID_ADDR                      0x000u
#define VRX_ID_RESET                     0x56525801u

#define VRX_BUILD_ADDR                   0x004u
#define VRX_BUILD_NUM_CHANNELS_SHIFT     0u
#define VRX_BUILD_NUM_CHANNELS_MASK      0x0000000Fu
#define VRX_BUILD_MAX_SF_SHIFT           4u
#define VRX_BUILD_MAX_SF_MASK            0x000000F0u

#define VRX_TICK_CYCLES_ADDR             0x008u
#define VRX_TICK_CYCLES_RESET            0x000004B0u
#define VRX_TICK_CYCLES_COUNT_SHIFT      0u
#define VRX_TICK_CYCLES_COUNT_MASK       0x0000FFFFu

#define VRX_IRQ_RAW_ADDR                 0x010u
#define VRX_IRQ_RAW_RESET                0x00000000u
#define VRX_IRQ_ENABLE_ADDR              0x014u
#define VRX_IRQ_ENABLE_RESET             0x00000000u
#define VRX_IRQ_STATUS_ADDR              0x018u
#define VRX_IRQ_STATUS_RESET             0x00000000u

/* Interrupt bits of channel c, the same in IRQ_RAW, IRQ_ENABLE and IRQ_STATUS */
#define VRX_IRQ_HEADER(c)                (1u << (4u * (c) + 0u))
#define VRX_IRQ_PACKET_END(c)            (1u << (4u * (c) + 1u))
#define VRX_IRQ_ERROR(c)                 (1u << (4u * (c) + 2u))
#define VRX_IRQ_OVERFLOW(c)              (1u << (4u * (c) + 3u))

/* Reading TIMESTAMP_LO copies the high half into TIMESTAMP_HI */
#define VRX_TIMESTAMP_LO_ADDR            0x020u
#define VRX_TIMESTAMP_LO_RESET           0x00000000u
#define VRX_TIMESTAMP_HI_ADDR            0x024u
#define VRX_TIMESTAMP_HI_RESET           0x00000000u
#define VRX_TIMESTAMP_LOAD_LO_ADDR       0x028u
#define VRX_TIMESTAMP_LOAD_LO_RESET      0x00000000u
#define VRX_TIMESTAMP_LOAD_HI_ADDR       0x02Cu
#define VRX_TIMESTAMP_LOAD_HI_RESET      0x00000000u

/* Counters take the written value on a write */
#define VRX_FFT_BUSY_ADDR                0x030u
#define VRX_FFT_BUSY_RESET               0x00000000u
#define VRX_FFT_CYCLES_ADDR              0x034u
#define VRX_FFT_CYCLES_RESET             0x00000000u
#define VRX_DROPPED_ABSENT_ADDR          0x040u
#define VRX_DROPPED_ABSENT_RESET         0x00000000u

/* Channel registers, at VRX_CH_ADDR(c, offset) */
#define VRX_CH_BASE                      0x400u
#define VRX_CH_STRIDE                    0x080u
#define VRX_CH_ADDR(c, offset)           (VRX_CH_BASE + VRX_CH_STRIDE * (c) + (offset))

#define VRX_CH_CONFIG_OFFSET             0x00u
#define VRX_CH_CONFIG_RESET              0x000220C0u
#define VRX_CH_CONFIG_ENABLE_SHIFT       0u
#define VRX_CH_CONFIG_ENABLE_MASK        0x00000001u
#define VRX_CH_CONFIG_SF_SHIFT           4u
#define VRX_CH_CONFIG_SF_MASK            0x000000F0u
#define VRX_CH_CONFIG_BW_SHIFT           8u
#define VRX_CH_CONFIG_BW_MASK            0x00000300u
#define VRX_CH_CONFIG_EQ_CAPTURE_SHIFT   10u
#define VRX_CH_CONFIG_EQ_CAPTURE_MASK    0x00000400u
#define VRX_CH_CONFIG_DET_LOG2K_SHIFT    12u
#define VRX_CH_CONFIG_DET_LOG2K_MASK     0x00003000u
#define VRX_CH_CONFIG_CAP_K_SHIFT        16u
#define VRX_CH_CONFIG_CAP_K_MASK         0x00070000u

#define VRX_BW_500K                      0u
#define VRX_BW_250K                      1u
#define VRX_BW_125K                      2u

#define VRX_CH_SYNC_WORD_OFFSET          0x04u
#define VRX_CH_SYNC_WORD_RESET           0x00200010u
#define VRX_CH_SYNC_WORD_S1_SHIFT        0u
#define VRX_CH_SYNC_WORD_S1_MASK         0x00000FFFu
#define VRX_CH_SYNC_WORD_S2_SHIFT        16u
#define VRX_CH_SYNC_WORD_S2_MASK         0x0FFF0000u

/* Thresholds are Q8.4 */
#define VRX_CH_THRESHOLD_OFFSET          0x08u
#define VRX_CH_THRESHOLD_RESET           0x004000A0u
#define VRX_CH_THRESHOLD_PAR_THR_SHIFT   0u
#define VRX_CH_THRESHOLD_PAR_THR_MASK    0x00000FFFu
#define VRX_CH_THRESHOLD_CAP_THR_SHIFT   16u
#define VRX_CH_THRESHOLD_CAP_THR_MASK    0x0FFF0000u

#define VRX_CH_NCO_FREQ_OFFSET           0x0Cu
#define VRX_CH_NCO_FREQ_RESET            0x00000000u

/* GAIN is Q8.8 */
#define VRX_CH_GAIN_OFFSET               0x10u
#define VRX_CH_GAIN_RESET                0x000C0100u
#define VRX_CH_GAIN_GAIN_SHIFT           0u
#define VRX_CH_GAIN_GAIN_MASK            0x0000FFFFu
#define VRX_CH_GAIN_LLR_SHIFT_SHIFT      16u
#define VRX_CH_GAIN_LLR_SHIFT_MASK       0x001F0000u

/* OVERFLOW is cleared by writing one, the other fields are read-only */
#define VRX_CH_STATUS_OFFSET             0x14u
#define VRX_CH_STATUS_RESET              0x00000000u
#define VRX_CH_STATUS_STATE_SHIFT        0u
#define VRX_CH_STATUS_STATE_MASK         0x00000007u
#define VRX_CH_STATUS_PENDING_SHIFT      3u
#define VRX_CH_STATUS_PENDING_MASK       0x00000008u
#define VRX_CH_STATUS_OVERFLOW_SHIFT     4u
#define VRX_CH_STATUS_OVERFLOW_MASK      0x00000010u
#define VRX_CH_STATUS_END_STATUS_SHIFT   8u
#define VRX_CH_STATUS_END_STATUS_MASK    0x0000FF00u

#define VRX_STATE_IDLE                   0u
#define VRX_STATE_SEARCH                 1u
#define VRX_STATE_ALIGN                  2u
#define VRX_STATE_SYNC                   3u
#define VRX_STATE_DOWN                   4u
#define VRX_STATE_HEADER                 5u
#define VRX_STATE_TRAINING               6u
#define VRX_STATE_PAYLOAD                7u

#define VRX_END_OK                       0u
#define VRX_END_OVERFLOW                 1u
#define VRX_END_OUTPUT_OVERRUN           2u
#define VRX_END_CAPTURE                  3u
#define VRX_END_DISABLED                 4u

/* Status of the last good header, F and T in Q11.8 sign-extended */
#define VRX_CH_HEADER_OFFSET             0x18u
#define VRX_CH_HEADER_RESET              0x00000000u
#define VRX_CH_HEADER_BITS_SHIFT         0u
#define VRX_CH_HEADER_BITS_MASK          0x03FFFFFFu
#define VRX_CH_FREQ_OFFSET               0x1Cu
#define VRX_CH_FREQ_RESET                0x00000000u
#define VRX_CH_TIME_OFFSET               0x20u
#define VRX_CH_TIME_RESET                0x00000000u
#define VRX_CH_LEVEL_OFFSET              0x24u
#define VRX_CH_LEVEL_RESET               0x00000000u
#define VRX_CH_LEVEL_RSSI_SHIFT          0u
#define VRX_CH_LEVEL_RSSI_MASK           0x0000FFFFu
#define VRX_CH_LEVEL_SNR_SHIFT           16u
#define VRX_CH_LEVEL_SNR_MASK            0xFFFF0000u

/* Channel counters */
#define VRX_CH_DETECT_OFFSET             0x40u
#define VRX_CH_DETECT_RESET              0x00000000u
#define VRX_CH_SYNC_FAIL_OFFSET          0x44u
#define VRX_CH_SYNC_FAIL_RESET           0x00000000u
#define VRX_CH_HEADER_ERROR_OFFSET       0x48u
#define VRX_CH_HEADER_ERROR_RESET        0x00000000u
#define VRX_CH_PACKET_OFFSET             0x4Cu
#define VRX_CH_PACKET_RESET              0x00000000u
#define VRX_CH_CAPTURE_OFFSET            0x50u
#define VRX_CH_CAPTURE_RESET             0x00000000u
#define VRX_CH_ABORT_OVERFLOW_OFFSET     0x54u
#define VRX_CH_ABORT_OVERFLOW_RESET      0x00000000u
#define VRX_CH_ABORT_OVERRUN_OFFSET      0x58u
#define VRX_CH_ABORT_OVERRUN_RESET       0x00000000u
#define VRX_CH_SEARCH_SKIP_OFFSET        0x5Cu
#define VRX_CH_SEARCH_SKIP_RESET         0x00000000u
#define VRX_CH_DROPPED_OFFSET            0x60u
#define VRX_CH_DROPPED_RESET             0x00000000u
#define VRX_CH_SATURATED_OFFSET          0x64u
#define VRX_CH_SATURATED_RESET           0x00000000u
#define VRX_CH_PACKET_END_OFFSET         0x68u
#define VRX_CH_PACKET_END_RESET          0x00000000u

/* Output stream burst types (TUSER) */
#define VRX_BURST_META                   0u
#define VRX_BURST_LLR                    1u
#define VRX_BURST_EQ                     2u
#define VRX_BURST_END                    3u

#endif

/* Mesolite-GNSS register map */
#ifndef MSL_REGS_H
#define MSL_REGS_H

/* Global registers */
#define MSL_ID                     0x0000u
#define MSL_VERSION                0x0004u
#define MSL_FE_CFG                 0x0010u
#define MSL_FE_BLANK               0x0014u
#define MSL_FE_RATE_K              0x0018u
#define MSL_FE_STALL_LIMIT         0x001Cu
#define MSL_FE_STATUS              0x0020u
#define MSL_FE_LOST                0x0024u
#define MSL_SAMPLE_INDEX_LO        0x0028u
#define MSL_SAMPLE_INDEX_HI        0x002Cu
#define MSL_AGC_WINDOW             0x0030u
#define MSL_AGC_SEQ                0x0034u
#define MSL_AGC_I_MAG              0x0038u
#define MSL_AGC_Q_MAG              0x003Cu
#define MSL_AGC_I_NEG              0x0040u
#define MSL_AGC_Q_NEG              0x0044u
#define MSL_AGC_BLANKED            0x0048u
#define MSL_CODE_LFSR              0x0060u
#define MSL_CODE_LENGTH            0x0064u
#define MSL_MEAS_CTRL              0x0080u
#define MSL_MEAS_PERIOD_INT        0x0084u
#define MSL_MEAS_PERIOD_FRAC       0x0088u
#define MSL_MEAS_FIRST_LO          0x008Cu
#define MSL_MEAS_FIRST_HI          0x0090u
#define MSL_MEAS_STATUS            0x0094u
#define MSL_MEAS_NEXT_LO           0x0098u
#define MSL_MEAS_NEXT_HI           0x009Cu
#define MSL_IRQ_STATUS             0x0180u
#define MSL_IRQ_ENABLE             0x0184u
#define MSL_CYCLES_LO              0x01A0u
#define MSL_CYCLES_HI              0x01A4u
#define MSL_LANE_CYCLES_LO         0x01A8u
#define MSL_LANE_CYCLES_HI         0x01ACu
#define MSL_CH_ACTIVE_LO           0x01C0u
#define MSL_CH_ACTIVE_HI           0x01C4u
#define MSL_CH_STOPPED_LO          0x01C8u
#define MSL_CH_STOPPED_HI          0x01CCu
#define MSL_UNIT_TIMEOUT           0x01D0u

/* Record rings */
#define MSL_NUM_RINGS              3u
#define MSL_RING_EPOCH             0u
#define MSL_RING_MEAS              1u
#define MSL_RING_NAV               2u
#define MSL_RING_STRIDE            0x20u
#define MSL_RING_BASE_LO(r)        (0x0100u + MSL_RING_STRIDE * (unsigned)(r))
#define MSL_RING_BASE_HI(r)        (0x0104u + MSL_RING_STRIDE * (unsigned)(r))
#define MSL_RING_CFG(r)            (0x0108u + MSL_RING_STRIDE * (unsigned)(r))
#define MSL_RING_WRITE_INDEX(r)    (0x010Cu + MSL_RING_STRIDE * (unsigned)(r))
#define MSL_RING_READ_INDEX(r)     (0x0110u + MSL_RING_STRIDE * (unsigned)(r))
#define MSL_RING_DROPS(r)          (0x0114u + MSL_RING_STRIDE * (unsigned)(r))
#define MSL_RING_STATUS(r)         (0x0118u + MSL_RING_STRIDE * (unsigned)(r))

/* Channel windows */
#define MSL_NUM_CHANNELS           64u
#define MSL_CH_WINDOW              0x1000u
#define MSL_CH_STRIDE              0x40u
#define MSL_CH_BASE(c)             (MSL_CH_WINDOW + MSL_CH_STRIDE * (unsigned)(c))
#define MSL_CH_CMD_OFFSET          0x00u
#define MSL_CH_STATUS_OFFSET       0x04u
#define MSL_CH_CFG_OFFSET          0x08u
#define MSL_CH_TRACK_OFFSET        0x0Cu
#define MSL_CH_SEEDS_OFFSET        0x10u
#define MSL_CH_START_BLOCK_OFFSET  0x14u
#define MSL_CH_CODE_CHIP_OFFSET    0x18u
#define MSL_CH_CODE_FRAC_OFFSET    0x1Cu
#define MSL_CH_CARR_PHASE_OFFSET   0x20u
#define MSL_CH_CARR_FREQ_OFFSET    0x24u
#define MSL_CH_CODE_FREQ_OFFSET    0x28u
#define MSL_CH_OL_CODE_INC_OFFSET  0x2Cu
#define MSL_CH_OL_CARR_INC_OFFSET  0x30u
#define MSL_CH_OL_EPOCH_OFFSET     0x34u
#define MSL_CH_EPOCH_OFFSET        0x38u
#define MSL_CH_CMD(c)              (MSL_CH_BASE(c) + MSL_CH_CMD_OFFSET)
#define MSL_CH_STATUS(c)           (MSL_CH_BASE(c) + MSL_CH_STATUS_OFFSET)
#define MSL_CH_CFG(c)              (MSL_CH_BASE(c) + MSL_CH_CFG_OFFSET)
#define MSL_CH_TRACK(c)            (MSL_CH_BASE(c) + MSL_CH_TRACK_OFFSET)
#define MSL_CH_SEEDS(c)            (MSL_CH_BASE(c) + MSL_CH_SEEDS_OFFSET)
#define MSL_CH_START_BLOCK(c)      (MSL_CH_BASE(c) + MSL_CH_START_BLOCK_OFFSET)
#define MSL_CH_CODE_CHIP(c)        (MSL_CH_BASE(c) + MSL_CH_CODE_CHIP_OFFSET)
#define MSL_CH_CODE_FRAC(c)        (MSL_CH_BASE(c) + MSL_CH_CODE_FRAC_OFFSET)
#define MSL_CH_CARR_PHASE(c)       (MSL_CH_BASE(c) + MSL_CH_CARR_PHASE_OFFSET)
#define MSL_CH_CARR_FREQ(c)        (MSL_CH_BASE(c) + MSL_CH_CARR_FREQ_OFFSET)
#define MSL_CH_CODE_FREQ(c)        (MSL_CH_BASE(c) + MSL_CH_CODE_FREQ_OFFSET)
#define MSL_CH_OL_CODE_INC(c)      (MSL_CH_BASE(c) + MSL_CH_OL_CODE_INC_OFFSET)
#define MSL_CH_OL_CARR_INC(c)      (MSL_CH_BASE(c) + MSL_CH_OL_CARR_INC_OFFSET)
#define MSL_CH_OL_EPOCH(c)         (MSL_CH_BASE(c) + MSL_CH_OL_EPOCH_OFFSET)
#define MSL_CH_EPOCH(c)            (MSL_CH_BASE(c) + MSL_CH_EPOCH_OFFSET)

/* Code memory window, 64-bit word w as low half at +8w and high half at +8w+4 */
#define MSL_CODE_MEM_BASE          0x2000u
#define MSL_CODE_MEM_END           0x27FFu
#define MSL_CODE_MEM_WORDS         256u
#define MSL_CODE_MEM_LO(w)         (MSL_CODE_MEM_BASE + 8u * (unsigned)(w))
#define MSL_CODE_MEM_HI(w)         (MSL_CODE_MEM_BASE + 8u * (unsigned)(w) + 4u)

/* Unit register blocks, forwarded by the host to their units */
#define MSL_RATE_SWITCH_BLOCK_BASE 0x00C0u
#define MSL_RATE_SWITCH_BLOCK_END  0x00FFu
#define MSL_PROFILE_BLOCK_BASE     0x0200u
#define MSL_PROFILE_BLOCK_END      0x03FFu
#define MSL_ACQ_BLOCK_BASE         0x0400u
#define MSL_ACQ_BLOCK_END          0x04FFu
#define MSL_POWER_BLOCK_BASE       0x0500u
#define MSL_POWER_BLOCK_END        0x05FFu
#define MSL_NAV_BLOCK_BASE         0x0600u
#define MSL_NAV_BLOCK_END          0x06FFu

/* Unit numbers of UNIT_TIMEOUT.OWED */
#define MSL_UNIT_RATE_SWITCH       1u
#define MSL_UNIT_LOOP              2u
#define MSL_UNIT_ACQ               3u
#define MSL_UNIT_POWER             4u
#define MSL_UNIT_DATA              5u

/* Reset values */
#define MSL_ID_RESET               0x4D534C31u
#define MSL_VERSION_RESET          0x01000000u
#define MSL_FE_CFG_RESET           0x00000000u
#define MSL_FE_BLANK_RESET         0x00000000u
#define MSL_FE_RATE_K_RESET        0x08637BD0u
#define MSL_FE_STALL_LIMIT_RESET   0x00000000u
#define MSL_AGC_WINDOW_RESET       0x00000000u
#define MSL_CODE_LFSR_RESET        0x0AAE9A04u
#define MSL_CODE_LENGTH_RESET      1023u
#define MSL_MEAS_CTRL_RESET        0x00000000u
#define MSL_MEAS_PERIOD_INT_RESET  32000000u
#define MSL_MEAS_PERIOD_FRAC_RESET 0x00000000u
#define MSL_IRQ_ENABLE_RESET       0x00000000u
#define MSL_UNIT_TIMEOUT_RESET     0x00000000u

/* VERSION */
#define MSL_VERSION_MAJOR_SHIFT    24u
#define MSL_VERSION_MAJOR_MASK     0xFF000000u
#define MSL_VERSION_MINOR_SHIFT    0u
#define MSL_VERSION_MINOR_MASK     0x0000FFFFu

/* FE_CFG */
#define MSL_FE_CFG_FORMAT_SHIFT        0u
#define MSL_FE_CFG_FORMAT_MASK         0x00000003u
#define MSL_FE_CFG_IQ_SWAP_SHIFT       2u
#define MSL_FE_CFG_IQ_SWAP_MASK        0x00000004u
#define MSL_FE_CFG_SPECTRAL_INV_SHIFT  3u
#define MSL_FE_CFG_SPECTRAL_INV_MASK   0x00000008u
#define MSL_FE_CFG_FE_ENABLE_SHIFT     4u
#define MSL_FE_CFG_FE_ENABLE_MASK      0x00000010u
#define MSL_FE_CFG_BLANK_PIN_SHIFT     5u
#define MSL_FE_CFG_BLANK_PIN_MASK      0x00000020u
#define MSL_FE_CFG_BLANK_DET_SHIFT     6u
#define MSL_FE_CFG_BLANK_DET_MASK      0x00000040u
#define MSL_FE_CFG_MASK                0x0000007Fu
#define MSL_FE_FORMAT_REAL1            0u
#define MSL_FE_FORMAT_REAL2            1u
#define MSL_FE_FORMAT_COMPLEX2         2u

/* FE_BLANK */
#define MSL_FE_BLANK_WINDOW_SHIFT      0u
#define MSL_FE_BLANK_WINDOW_MASK       0x0000000Fu
#define MSL_FE_BLANK_THRESHOLD_SHIFT   8u
#define MSL_FE_BLANK_THRESHOLD_MASK    0x00007F00u
#define MSL_FE_BLANK_MASK              0x00007F0Fu

/* FE_STATUS */
#define MSL_FE_STATUS_STREAM_BREAK_SHIFT   0u
#define MSL_FE_STATUS_STREAM_BREAK_MASK    0x00000001u
#define MSL_FE_STATUS_FIFO_CLEARING_SHIFT  1u
#define MSL_FE_STATUS_FIFO_CLEARING_MASK   0x00000002u

/* AGC_WINDOW */
#define MSL_AGC_WINDOW_SHIFT           0u
#define MSL_AGC_WINDOW_MASK            0x0000FFFFu

/* CODE_LFSR and CODE_LENGTH */
#define MSL_CODE_LFSR_TAPS1_SHIFT      0u
#define MSL_CODE_LFSR_TAPS1_MASK       0x000003FFu
#define MSL_CODE_LFSR_TAPS2_SHIFT      10u
#define MSL_CODE_LFSR_TAPS2_MASK       0x000FFC00u
#define MSL_CODE_LFSR_STAGES1_SHIFT    20u
#define MSL_CODE_LFSR_STAGES1_MASK     0x00F00000u
#define MSL_CODE_LFSR_STAGES2_SHIFT    24u
#define MSL_CODE_LFSR_STAGES2_MASK     0x0F000000u
#define MSL_CODE_LFSR_MASK             0x0FFFFFFFu
#define MSL_CODE_LFSR_TAPS1_RESET      0x204u
#define MSL_CODE_LFSR_TAPS2_RESET      0x3A6u
#define MSL_CODE_LFSR_STAGES1_RESET    10u
#define MSL_CODE_LFSR_STAGES2_RESET    10u
/* A write stores each STAGES field clamped to MIN..MAX, and a read returns the stored value */
#define MSL_CODE_LFSR_STAGES_MIN       2u
#define MSL_CODE_LFSR_STAGES_MAX       10u
#define MSL_CODE_LENGTH_SHIFT          0u
#define MSL_CODE_LENGTH_MASK           0x000003FFu

/* MEAS */
#define MSL_MEAS_CTRL_ENABLE_SHIFT         0u
#define MSL_MEAS_CTRL_ENABLE_MASK          0x00000001u
#define MSL_MEAS_PERIOD_FRAC_MASK          0x0000FFFFu
#define MSL_MEAS_STATUS_SEQ_SHIFT          0u
#define MSL_MEAS_STATUS_SEQ_MASK           0x0000FFFFu
#define MSL_MEAS_STATUS_COUNT_SHIFT        16u
#define MSL_MEAS_STATUS_COUNT_MASK         0x007F0000u
#define MSL_MEAS_PERIOD_MIN                131072u

/* RING_BASE_LO, RING_BASE_HI, RING_CFG, RING_STATUS */
#define MSL_RING_BASE_LO_MASK              0xFFFFFFC0u
#define MSL_RING_BASE_HI_MASK              0x000000FFu
#define MSL_RING_CFG_ENABLE_SHIFT          0u
#define MSL_RING_CFG_ENABLE_MASK           0x00000001u
#define MSL_RING_CFG_SIZE_LOG2_SHIFT       8u
#define MSL_RING_CFG_SIZE_LOG2_MASK        0x00001F00u
#define MSL_RING_SIZE_LOG2_MAX             16u
#define MSL_RING_STATUS_HALTED_SHIFT       0u
#define MSL_RING_STATUS_HALTED_MASK        0x00000001u
#define MSL_RING_STATUS_RESP_SHIFT         1u
#define MSL_RING_STATUS_RESP_MASK          0x00000006u
#define MSL_RING_STATUS_BUSY_SHIFT         3u
#define MSL_RING_STATUS_BUSY_MASK          0x00000008u

/* IRQ_STATUS and IRQ_ENABLE */
#define MSL_IRQ_CHAN_STOP_SHIFT            0u
#define MSL_IRQ_STREAM_BREAK_SHIFT         1u
#define MSL_IRQ_MEAS_DONE_SHIFT            2u
#define MSL_IRQ_RING_FULL_SHIFT            3u
#define MSL_IRQ_RING_ERROR_SHIFT           4u
#define MSL_IRQ_AGC_SHIFT                  5u
#define MSL_IRQ_ACQ_DONE_SHIFT             6u
#define MSL_IRQ_LOSS_OF_LOCK_SHIFT         7u
#define MSL_IRQ_REFUSED_SHIFT              8u
#define MSL_IRQ_FRAME_SYNC_SHIFT           9u
#define MSL_IRQ_FRAME_LOSS_SHIFT           10u
#define MSL_IRQ_RATE_SWITCH_SHIFT          11u
#define MSL_IRQ_WAKE_SHIFT                 12u
#define MSL_IRQ_UNIT_TIMEOUT_SHIFT         13u
#define MSL_IRQ_CHAN_STOP_MASK             0x00000001u
#define MSL_IRQ_STREAM_BREAK_MASK          0x00000002u
#define MSL_IRQ_MEAS_DONE_MASK             0x00000004u
#define MSL_IRQ_RING_FULL_MASK             0x00000008u
#define MSL_IRQ_RING_ERROR_MASK            0x00000010u
#define MSL_IRQ_AGC_MASK                   0x00000020u
#define MSL_IRQ_ACQ_DONE_MASK              0x00000040u
#define MSL_IRQ_LOSS_OF_LOCK_MASK          0x00000080u
#define MSL_IRQ_REFUSED_MASK               0x00000100u
#define MSL_IRQ_FRAME_SYNC_MASK            0x00000200u
#define MSL_IRQ_FRAME_LOSS_MASK            0x00000400u
#define MSL_IRQ_RATE_SWITCH_MASK           0x00000800u
#define MSL_IRQ_WAKE_MASK                  0x00001000u
#define MSL_IRQ_UNIT_TIMEOUT_MASK          0x00002000u
#define MSL_IRQ_MASK                       0x00003FFFu

/* UNIT_TIMEOUT */
#define MSL_UNIT_TIMEOUT_COUNT_SHIFT       0u
#define MSL_UNIT_TIMEOUT_COUNT_MASK        0x0000FFFFu
#define MSL_UNIT_TIMEOUT_OWED_SHIFT        16u
#define MSL_UNIT_TIMEOUT_OWED_MASK         0x003E0000u
#define MSL_UNIT_TIMEOUT_CYCLES            64u

/* CH_CMD */
#define MSL_CH_CMD_SHIFT                   0u
#define MSL_CH_CMD_MASK                    0x00000003u
#define MSL_CH_CMD_NONE                    0u
#define MSL_CH_CMD_START                   1u
#define MSL_CH_CMD_STOP                    2u

/* CH_STATUS */
#define MSL_CH_STATUS_STATE_SHIFT          0u
#define MSL_CH_STATUS_STATE_MASK           0x00000003u
#define MSL_CH_STATUS_GEN_SHIFT            2u
#define MSL_CH_STATUS_GEN_MASK             0x0000000Cu
#define MSL_CH_STATUS_CAUSE_SHIFT          4u
#define MSL_CH_STATUS_CAUSE_MASK           0x00000070u
#define MSL_CH_STATUS_REFUSED_SHIFT        7u
#define MSL_CH_STATUS_REFUSED_MASK         0x00000080u
#define MSL_CH_STATUS_SPACING_REFUSED_SHIFT 8u
#define MSL_CH_STATUS_SPACING_REFUSED_MASK 0x00000100u
#define MSL_CH_STATE_IDLE                  0u
#define MSL_CH_STATE_ACTIVE                1u
#define MSL_CH_STATE_STOPPING              2u
#define MSL_CH_STATE_SLEEPING              3u
#define MSL_CH_CAUSE_NONE                  0u
#define MSL_CH_CAUSE_HOST                  1u
#define MSL_CH_CAUSE_OVERRUN               2u
#define MSL_CH_CAUSE_STREAM_BREAK          3u

/* CH_CFG */
#define MSL_CH_CFG_CODE_SOURCE_SHIFT       0u
#define MSL_CH_CFG_CODE_SOURCE_MASK        0x00000001u
#define MSL_CH_CFG_CODE_SLOT_SHIFT         1u
#define MSL_CH_CFG_CODE_SLOT_MASK          0x0000001Eu
#define MSL_CH_CFG_OPEN_LOOP_SHIFT         5u
#define MSL_CH_CFG_OPEN_LOOP_MASK          0x00000020u
#define MSL_CH_CFG_MASK                    0x0000003Fu

/* CH_TRACK */
#define MSL_CH_TRACK_SPACING_SHIFT         0u
#define MSL_CH_TRACK_SPACING_MASK          0x00000007u
#define MSL_CH_TRACK_INT_LEN_SHIFT         3u
#define MSL_CH_TRACK_INT_LEN_MASK          0x000000F8u
#define MSL_CH_TRACK_PROFILE_SHIFT         8u
#define MSL_CH_TRACK_PROFILE_MASK          0x00000300u
#define MSL_CH_TRACK_AT_EPOCH_SHIFT        15u
#define MSL_CH_TRACK_AT_EPOCH_MASK         0x00008000u
#define MSL_CH_TRACK_APPLY_EPOCH_SHIFT     16u
#define MSL_CH_TRACK_APPLY_EPOCH_MASK      0xFFFF0000u
#define MSL_CH_TRACK_MASK                  0x000003FFu

/* CH_SEEDS, CH_CODE_CHIP, CH_OL_EPOCH, CH_EPOCH */
#define MSL_CH_SEEDS_SEED1_SHIFT           0u
#define MSL_CH_SEEDS_SEED1_MASK            0x000003FFu
#define MSL_CH_SEEDS_SEED2_SHIFT           10u
#define MSL_CH_SEEDS_SEED2_MASK            0x000FFC00u
#define MSL_CH_SEEDS_MASK                  0x000FFFFFu
#define MSL_CH_CODE_CHIP_MASK              0x000003FFu
#define MSL_CH_OL_EPOCH_MASK               0x0000FFFFu
#define MSL_CH_EPOCH_MASK                  0x0000FFFFu

/* Rate switch and loop registers */
#define MSL_RS_CTRL                0x00C0u
#define MSL_RS_RATE_K              0x00C4u
#define MSL_RS_RATIO               0x00C8u
#define MSL_RS_PERIOD_INT          0x00CCu
#define MSL_RS_PERIOD_FRAC         0x00D0u
#define MSL_RS_CORE_RATIO          0x00D4u
#define MSL_RS_BLOCK               0x00D8u
#define MSL_RS_DEAD                0x00DCu
#define MSL_RS_INC_SCALE           0x00E0u
#define MSL_RS_CYCLES              0x00E4u
#define MSL_LOOP_PROFILE_BASE(p)   (0x0200u + 0x40u * (unsigned)(p))
#define MSL_LOOP_DLL_GAIN(p)       (MSL_LOOP_PROFILE_BASE(p) + 0x00u)
#define MSL_LOOP_PLL_K1(p)         (MSL_LOOP_PROFILE_BASE(p) + 0x04u)
#define MSL_LOOP_PLL_K2(p)         (MSL_LOOP_PROFILE_BASE(p) + 0x08u)
#define MSL_LOOP_FLL_GAIN(p)       (MSL_LOOP_PROFILE_BASE(p) + 0x0Cu)
#define MSL_LOOP_HANDOFF_MS(p)     (MSL_LOOP_PROFILE_BASE(p) + 0x10u)
#define MSL_LOOP_LOCK(p)           (MSL_LOOP_PROFILE_BASE(p) + 0x14u)
#define MSL_LOOP_CN0(p)            (MSL_LOOP_PROFILE_BASE(p) + 0x18u)
#define MSL_LOOP_IF                0x0300u
#define MSL_LOOP_CODE_FREQ         0x0304u
#define MSL_LOOP_LOL_LO            0x0308u
#define MSL_LOOP_LOL_HI            0x030Cu
#define MSL_LOOP_BLOCK_BASE        0x0200u
#define MSL_LOOP_BLOCK_END         0x03FFu

/* Loop register fields and reset values */
#define MSL_LOOP_GAIN_MASK                 0x00007FFFu
#define MSL_LOOP_FLL_ASSIST_SHIFT          16u
#define MSL_LOOP_FLL_ASSIST_MASK           0x00010000u
#define MSL_LOOP_HANDOFF_START_SHIFT       0u
#define MSL_LOOP_HANDOFF_START_MASK        0x0000FFFFu
#define MSL_LOOP_HANDOFF_WAKE_SHIFT        16u
#define MSL_LOOP_HANDOFF_WAKE_MASK         0xFFFF0000u
#define MSL_LOOP_LOCK_PLL_THRESHOLD_SHIFT  0u
#define MSL_LOOP_LOCK_PLL_THRESHOLD_MASK   0x000000FFu
#define MSL_LOOP_LOCK_FLL_THRESHOLD_SHIFT  8u
#define MSL_LOOP_LOCK_FLL_THRESHOLD_MASK   0x0000FF00u
#define MSL_LOOP_LOCK_COUNT_SHIFT          16u
#define MSL_LOOP_LOCK_COUNT_MASK           0x001F0000u
#define MSL_LOOP_CN0_SHIFT_MASK            0x00000007u
#define MSL_LOOP_DLL_GAIN_RESET            2048u
#define MSL_LOOP_PLL_K1_RESET              6523u
#define MSL_LOOP_PLL_K2_RESET              131u
#define MSL_LOOP_FLL_GAIN_RESET            6523u
#define MSL_LOOP_HANDOFF_MS_RESET          0x00320190u
#define MSL_LOOP_LOCK_RESET                0x00146060u
#define MSL_LOOP_CN0_RESET                 3u
#define MSL_LOOP_IF_RESET                  0u
#define MSL_LOOP_CODE_FREQ_RESET           261888000u

/* Rate switch fields and reset values */
#define MSL_RS_CTRL_ARM_SHIFT              0u
#define MSL_RS_CTRL_ARM_MASK               0x00000001u
#define MSL_RS_CTRL_ARMED_SHIFT            1u
#define MSL_RS_CTRL_ARMED_MASK             0x00000002u
#define MSL_RS_CTRL_DONE_SHIFT             2u
#define MSL_RS_CTRL_DONE_MASK              0x00000004u
#define MSL_RS_CTRL_CANCELLED_SHIFT        3u
#define MSL_RS_CTRL_CANCELLED_MASK         0x00000008u
#define MSL_RS_CTRL_STROBED_SHIFT          4u
#define MSL_RS_CTRL_STROBED_MASK           0x00000010u
#define MSL_RS_PERIOD_FRAC_MASK            0x0000FFFFu
#define MSL_RS_CTRL_RESET                  0x00000000u
#define MSL_RS_RATE_K_RESET                0x00000000u
#define MSL_RS_RATIO_RESET                 0x00000000u
#define MSL_RS_PERIOD_INT_RESET            0x00000000u
#define MSL_RS_PERIOD_FRAC_RESET           0x00000000u
#define MSL_RS_CORE_RATIO_RESET            0x00000000u
#define MSL_RS_INC_SCALE_RESET             0x00000000u

/* Power control */
#define MSL_PWR_CTRL               0x0500u
#define MSL_PWR_ON_BLOCKS          0x0504u
#define MSL_PWR_OFF_BLOCKS         0x0508u
#define MSL_PWR_STATUS             0x050Cu
#define MSL_PWR_WAKE_BLOCKS        0x0510u
#define MSL_PWR_LATCH_GUARD        0x0514u
#define MSL_PWR_OFF_BLOCK          0x0518u
#define MSL_PWR_WAKE_BLOCK         0x051Cu
/* Counters 0 to 6 lie below PWR_ON_COUNT, counters 7 and up from 0x0560 */
#define MSL_PWR_COUNT_LO(u)        (((unsigned)(u) < 7u ? 0x0520u : 0x0528u) + 8u * (unsigned)(u))
#define MSL_PWR_COUNT_HI(u)        (MSL_PWR_COUNT_LO(u) + 4u)
#define MSL_PWR_ON_COUNT           0x0558u
#define MSL_PWR_OFF_COUNT          0x055Cu

#define MSL_PWR_CTRL_DUTY_ENABLE_SHIFT     0u
#define MSL_PWR_CTRL_DUTY_ENABLE_MASK      0x00000001u
#define MSL_PWR_CTRL_FORCE_CLOCKS_SHIFT    1u
#define MSL_PWR_CTRL_FORCE_CLOCKS_MASK     0x00000002u
#define MSL_PWR_CTRL_STATS_CLEAR_SHIFT     2u
#define MSL_PWR_CTRL_STATS_CLEAR_MASK      0x00000004u
#define MSL_PWR_STATUS_STATE_SHIFT         0u
#define MSL_PWR_STATUS_STATE_MASK          0x00000003u
#define MSL_PWR_STATE_ON                   0u
#define MSL_PWR_STATE_SLEEP                1u
#define MSL_PWR_STATE_OFF                  2u
#define MSL_PWR_STATE_WAKE                 3u
#define MSL_PWR_WAKE_BLOCKS_MASK           0x000000FFu

/* PWR_COUNT counters */
#define MSL_NUM_PWR_COUNTS                 11u
#define MSL_PWR_COUNT_CYCLES               0u
#define MSL_PWR_COUNT_LANE                 1u
#define MSL_PWR_COUNT_ACQ                  2u
#define MSL_PWR_COUNT_LOOP                 3u
#define MSL_PWR_COUNT_DATA                 4u
#define MSL_PWR_COUNT_MEAS                 5u
#define MSL_PWR_COUNT_DMA                  6u
#define MSL_PWR_COUNT_SCHED                7u
#define MSL_PWR_COUNT_RING                 8u
#define MSL_PWR_COUNT_FE_CORE              9u
#define MSL_PWR_COUNT_HOST_CHAN            10u

#define MSL_PWR_CTRL_RESET                 0x00000000u
#define MSL_PWR_ON_BLOCKS_RESET            100u
#define MSL_PWR_OFF_BLOCKS_RESET           890u
#define MSL_PWR_WAKE_BLOCKS_RESET          10u
#define MSL_PWR_LATCH_GUARD_RESET          67584u

/* Acquisition */
#define MSL_ACQ_CTRL               0x0400u
#define MSL_ACQ_CODE               0x0404u
#define MSL_ACQ_CENTER_FREQ        0x0408u
#define MSL_ACQ_BIN_STEP           0x040Cu
#define MSL_ACQ_SEARCH             0x0410u
#define MSL_ACQ_SNAPSHOT_LO        0x0414u
#define MSL_ACQ_SNAPSHOT_HI        0x0418u
#define MSL_ACQ_THRESHOLD          0x041Cu
#define MSL_ACQ_HANDOFF_CHAN       0x0420u
#define MSL_ACQ_PEAK_LO            0x0430u
#define MSL_ACQ_PEAK_HI            0x0434u
#define MSL_ACQ_PEAK_PHASE         0x0438u
#define MSL_ACQ_PEAK_BIN           0x043Cu
#define MSL_ACQ_SECOND_LO          0x0440u
#define MSL_ACQ_SECOND_HI          0x0444u
#define MSL_ACQ_STATUS             0x0448u
#define MSL_ACQ_CYCLES             0x044Cu

/* Data extraction */
#define MSL_DE_CTRL                        0x0600u
#define MSL_DE_BIT_SYNC                    0x0604u
#define MSL_DE_MON                         0x0608u
#define MSL_DE_NAV_COUNT                   0x060Cu
#define MSL_DE_CTRL_RESET                  0x00000000u
#define MSL_DE_BIT_SYNC_RESET              0x00000810u
#define MSL_DE_CTRL_ENABLE_SHIFT           0u
#define MSL_DE_CTRL_ENABLE_MASK            0x00000001u
#define MSL_DE_CTRL_MON_CHAN_SHIFT         8u
#define MSL_DE_CTRL_MON_CHAN_MASK          0x00003F00u
#define MSL_DE_BIT_SYNC_COUNT_SHIFT        0u
#define MSL_DE_BIT_SYNC_COUNT_MASK         0x000000FFu
#define MSL_DE_BIT_SYNC_MARGIN_SHIFT       8u
#define MSL_DE_BIT_SYNC_MARGIN_MASK        0x0000FF00u
#define MSL_DE_MON_MAG_SHIFT               0u
#define MSL_DE_MON_MAG_MASK                0x00FFFFFFu
#define MSL_DE_MON_BIT_SHIFT               24u
#define MSL_DE_MON_BIT_MASK                0x01000000u
#define MSL_DE_MON_VALID_SHIFT             31u
#define MSL_DE_MON_VALID_MASK              0x80000000u
#define MSL_CH_DATA_OFFSET                 0x3Cu
#define MSL_CH_DATA(c)                     (MSL_CH_BASE(c) + MSL_CH_DATA_OFFSET)
#define MSL_CH_DATA_BIT_SYNC_SHIFT         0u
#define MSL_CH_DATA_BIT_SYNC_MASK          0x00000001u
#define MSL_CH_DATA_EDGE_SHIFT             1u
#define MSL_CH_DATA_EDGE_MASK              0x0000003Eu
#define MSL_CH_DATA_FRAME_SYNC_SHIFT       6u
#define MSL_CH_DATA_FRAME_SYNC_MASK        0x00000040u
#define MSL_CH_DATA_INVERTED_SHIFT         7u
#define MSL_CH_DATA_INVERTED_MASK          0x00000080u
#define MSL_CH_DATA_MASK                   0x000000FFu

/* Data-extraction fields in beats 6 and 7 of the measurement record */
#define MSL_DATA_BIT_COUNT_SHIFT           0u
#define MSL_DATA_BIT_COUNT_MASK            0x0000FFFFu
#define MSL_DATA_BIT_EPOCH_SHIFT           16u
#define MSL_DATA_BIT_EPOCH_MASK            0x001F0000u
#define MSL_DATA_BIT_SYNC_SHIFT            24u
#define MSL_DATA_FRAME_SYNC_SHIFT          25u
#define MSL_DATA_INVERTED_SHIFT            26u
#define MSL_DATA_TOW_MASK                  0x0001FFFFu

/* Navigation-bit record, beat 0 */
#define MSL_NAV_BIT_SYNC_SHIFT             18u
#define MSL_NAV_FRAME_SYNC_SHIFT           19u
#define MSL_NAV_INVERTED_SHIFT             20u
#define MSL_NAV_COUNT_SHIFT                24u
#define MSL_NAV_COUNT_MASK                 0x7Fu
#define MSL_NAV_EPOCH_SHIFT                32u

/* Acquisition: registers beyond the fixed block, fields and reset values */
#define MSL_ACQ_CODE_FREQ                  0x0424u
#define MSL_ACQ_REQUANT                    0x0428u
#define MSL_ACQ_HANDOFF_BLOCK              0x042Cu
#define MSL_ACQ_START_LO                   0x0450u
#define MSL_ACQ_START_HI                   0x0454u
#define MSL_ACQ_CTRL_START_MASK            0x00000001u
#define MSL_ACQ_CTRL_BUSY_MASK             0x00000002u
#define MSL_ACQ_CTRL_HANDOFF_MASK          0x00000008u
#define MSL_ACQ_CTRL_ABORT_MASK            0x00000010u
#define MSL_ACQ_CODE_SEED1_SHIFT           0u
#define MSL_ACQ_CODE_SEED1_MASK            0x000003FFu
#define MSL_ACQ_CODE_SEED2_SHIFT           10u
#define MSL_ACQ_CODE_SEED2_MASK            0x000FFC00u
#define MSL_ACQ_CODE_SOURCE_SHIFT          20u
#define MSL_ACQ_CODE_SOURCE_MASK           0x00100000u
#define MSL_ACQ_CODE_SLOT_SHIFT            21u
#define MSL_ACQ_CODE_SLOT_MASK             0x01E00000u
#define MSL_ACQ_SEARCH_BINS_SHIFT          0u
#define MSL_ACQ_SEARCH_BINS_MASK           0x0000007Fu
#define MSL_ACQ_SEARCH_COHERENT_SHIFT      8u
#define MSL_ACQ_SEARCH_COHERENT_MASK       0x00001F00u
#define MSL_ACQ_SEARCH_DWELLS_SHIFT        16u
#define MSL_ACQ_SEARCH_DWELLS_MASK         0x001F0000u
#define MSL_ACQ_THRESHOLD_MASK             0x0000FFFFu
#define MSL_ACQ_HANDOFF_CHAN_MASK          0x0000003Fu
#define MSL_ACQ_REQUANT_MASK               0x00000FFFu
#define MSL_ACQ_PEAK_HI_MASK               0x000000FFu
#define MSL_ACQ_PEAK_PHASE_SHIFT           0u
#define MSL_ACQ_PEAK_PHASE_MASK            0x000007FFu
#define MSL_ACQ_SECOND_PHASE_SHIFT         16u
#define MSL_ACQ_SECOND_PHASE_MASK          0x07FF0000u
#define MSL_ACQ_PEAK_BIN_SHIFT             0u
#define MSL_ACQ_PEAK_BIN_MASK              0x0000003Fu
#define MSL_ACQ_SECOND_BIN_SHIFT           16u
#define MSL_ACQ_SECOND_BIN_MASK            0x003F0000u
#define MSL_ACQ_STATUS_DONE_MASK           0x00000001u
#define MSL_ACQ_STATUS_FOUND_MASK          0x00000002u
#define MSL_ACQ_STATUS_HANDED_OFF_MASK     0x00000004u
#define MSL_ACQ_STATUS_HANDOFF_REFUSED_MASK 0x00000008u
#define MSL_ACQ_STATUS_START_REFUSED_MASK  0x00000010u
#define MSL_ACQ_STATUS_ERROR_SHIFT         5u
#define MSL_ACQ_STATUS_ERROR_MASK          0x000000E0u
#define MSL_ACQ_ERROR_NONE                 0u
#define MSL_ACQ_ERROR_ABORTED              1u
#define MSL_ACQ_ERROR_STREAM_BREAK         2u
#define MSL_ACQ_ERROR_OVERRUN              3u
#define MSL_ACQ_ERROR_BAD_CONFIG           4u
#define MSL_ACQ_BIN_STEP_RESET             128000u
#define MSL_ACQ_SEARCH_RESET               0x00010140u
#define MSL_ACQ_THRESHOLD_RESET            0x00000180u
#define MSL_ACQ_CODE_FREQ_RESET            261888000u
#define MSL_ACQ_REQUANT_RESET              12u

/* AXI responses */
#define MSL_RESP_OKAY                      0u
#define MSL_RESP_EXOKAY                    1u
#define MSL_RESP_SLVERR                    2u
#define MSL_RESP_DECERR                    3u

/* Records */
#define MSL_RECORD_BYTES                   64u
#define MSL_RECORD_BEATS                   8u
#define MSL_REC_TYPE_EPOCH                 1u
#define MSL_REC_TYPE_MEAS                  2u
#define MSL_REC_TYPE_NAV                   3u

/* Epoch record loop fields: beat 4 bits */
#define MSL_REC_EPOCH_UPDATE_BIT           10u
#define MSL_REC_EPOCH_NU_VALID_BIT         11u
#define MSL_REC_EPOCH_FLL_LOCK_BIT         12u
#define MSL_REC_EPOCH_PLL_LOCK_BIT         13u
#define MSL_REC_EPOCH_LOSS_OF_LOCK_BIT     14u
#define MSL_REC_EPOCH_BIT_SYNC_BIT         15u
#define MSL_REC_EPOCH_GRID_SHIFT           16u
#define MSL_REC_EPOCH_PLL_COUNT_SHIFT      21u
#define MSL_REC_EPOCH_FLL_COUNT_SHIFT      26u
#define MSL_REC_EPOCH_WAKE_BIT             31u
#define MSL_REC_EPOCH_CARR_FREQ_SHIFT      32u

#endif /* MSL_REGS_H */

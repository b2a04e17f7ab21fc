/* Hawkesbury-DAQ register map, as flight software sees it over APB4 */
#ifndef HDQ_REGS_H
#define HDQ_REGS_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define HDQ_NUM_LANES    4u
#define HDQ_NUM_CHANNELS 16u
#define HDQ_NUM_PAIRS    8u
#define HDQ_NUM_CAPTURE_CHANNELS 4u

/* Field helpers: HDQ_FIELD(HDQ_QUAL_RISE_QUAL, 12) places a value, HDQ_GET reads it back */
#define HDQ_FIELD(field, value) ((((uint32_t)(value)) << field##_SHIFT) & field##_MASK)
#define HDQ_GET(field, word)    ((((uint32_t)(word)) & field##_MASK) >> field##_SHIFT)

/* Global registers */
#define HDQ_ID             0x000u
#define HDQ_VERSION        0x004u
#define HDQ_CTRL           0x008u
#define HDQ_COMMIT         0x00Cu
#define HDQ_CMD            0x010u
#define HDQ_STATUS         0x014u
#define HDQ_COMMIT_PENDING 0x018u
#define HDQ_IRQ_STATUS     0x01Cu
#define HDQ_IRQ_MASK       0x020u
#define HDQ_TIME_LOAD_HI   0x024u
#define HDQ_TIME_LOAD_LO   0x028u
#define HDQ_TIME_NOW_HI    0x02Cu
#define HDQ_TIME_NOW_LO    0x030u
#define HDQ_PPS_PERIOD     0x034u
#define HDQ_ERROR_COUNTS   0x038u
#define HDQ_LANE_STATUS    0x03Cu
#define HDQ_PATTERN_ERRORS(lane) (0x040u + 4u * (uint32_t)(lane))
#define HDQ_CONFIG_CORRECTIONS   0x054u
#define HDQ_SPEC_OVERRUNS        0x058u
#define HDQ_SPEC_ERRORS          0x05Cu
#define HDQ_BURST_COUNT          0x060u
#define HDQ_SNAP_CAPTURES        0x064u
#define HDQ_SNAP_MISSED          0x068u
#define HDQ_SNAP_ERRORS          0x06Cu

#define HDQ_ID_VALUE      0x48445141u
#define HDQ_VERSION_VALUE 0x00010300u

/* CTRL */
#define HDQ_CTRL_ACQ_EN_SHIFT       0u
#define HDQ_CTRL_ACQ_EN_MASK        0x00000001u
#define HDQ_CTRL_TEST_PATTERN_SHIFT 4u
#define HDQ_CTRL_TEST_PATTERN_MASK  0x000000F0u
#define HDQ_CTRL_BURST_EN_SHIFT     8u
#define HDQ_CTRL_BURST_EN_MASK      0x00000100u
#define HDQ_CTRL_RESET              0x00000000u

/* COMMIT */
#define HDQ_COMMIT_GO 0x00000001u

/* CMD, write-only commands that act in the cycle after the write */
#define HDQ_CMD_REALIGN  0x00000001u
#define HDQ_CMD_FLUSH    0x00000002u
#define HDQ_CMD_TIME_SET 0x00000004u
#define HDQ_CMD_SNAP_ARM   0x00000008u
#define HDQ_CMD_SNAP_FORCE 0x00000010u
#define HDQ_CMD_SNAP_ABORT 0x00000020u

/* STATUS */
#define HDQ_STATUS_LOCKED       0x00000001u
#define HDQ_STATUS_STOPPED      0x00000002u
#define HDQ_STATUS_BUFFER_READY 0x00000004u
#define HDQ_STATUS_FLUSH_BUSY   0x00000008u
#define HDQ_STATUS_COMMIT_BUSY  0x00000010u
#define HDQ_STATUS_SPEC_ACTIVE  0x00000020u
#define HDQ_STATUS_SPEC_BUSY    0x00000040u
#define HDQ_STATUS_SNAP_ARMED   0x00000080u
#define HDQ_STATUS_SNAP_FILLING 0x00000100u
#define HDQ_STATUS_SNAP_SENDING 0x00000200u

/* COMMIT_PENDING, one bit a channel */
#define HDQ_COMMIT_PENDING_MASK 0x0000FFFFu

/* IRQ_STATUS (write one to clear) and IRQ_MASK */
#define HDQ_IRQ_ALIGN_ERROR    0x00000001u
#define HDQ_IRQ_PATTERN_ERROR  0x00000002u
#define HDQ_IRQ_TIME_FIFO_DROP 0x00000004u
#define HDQ_IRQ_SINGLE_ERROR   0x00000008u
#define HDQ_IRQ_DOUBLE_ERROR   0x00000010u
#define HDQ_IRQ_COMMIT_DONE    0x00000020u
#define HDQ_IRQ_COMMIT_FORCED  0x00000040u
#define HDQ_IRQ_ENG_MERGED     0x00000080u
#define HDQ_IRQ_CONFIG_UPSET   0x00000100u
#define HDQ_IRQ_SPEC_OVERRUN   0x00000200u
#define HDQ_IRQ_SPEC_SINGLE    0x00000400u
#define HDQ_IRQ_SPEC_DOUBLE    0x00000800u
#define HDQ_IRQ_BURST          0x00001000u
#define HDQ_IRQ_SNAP_READY     0x00002000u
#define HDQ_IRQ_ALL            0x00003FFFu
#define HDQ_IRQ_STATUS_RESET   0x00000000u
#define HDQ_IRQ_MASK_RESET     0x00000000u

/* TIME_LOAD_HI (STime), TIME_LOAD_LO (PTime), TIME_NOW_HI and TIME_NOW_LO */
#define HDQ_TIME_HALF_SHIFT 0u
#define HDQ_TIME_HALF_MASK  0x00FFFFFFu

/* ERROR_COUNTS, each count saturates at 255 */
#define HDQ_ERROR_COUNTS_SINGLE_SHIFT     0u
#define HDQ_ERROR_COUNTS_SINGLE_MASK      0x000000FFu
#define HDQ_ERROR_COUNTS_DOUBLE_SHIFT     8u
#define HDQ_ERROR_COUNTS_DOUBLE_MASK      0x0000FF00u
#define HDQ_ERROR_COUNTS_TIME_DROPS_SHIFT 16u
#define HDQ_ERROR_COUNTS_TIME_DROPS_MASK  0x00FF0000u
#define HDQ_ERROR_COUNTS_ENG_MERGED_SHIFT 24u
#define HDQ_ERROR_COUNTS_ENG_MERGED_MASK  0xFF000000u

/* LANE_STATUS */
#define HDQ_LANE_STATUS_LOCKED_SHIFT      0u
#define HDQ_LANE_STATUS_LOCKED_MASK       0x0000000Fu
#define HDQ_LANE_STATUS_ALIGN_ERROR_SHIFT 4u
#define HDQ_LANE_STATUS_ALIGN_ERROR_MASK  0x000000F0u

/* PATTERN_ERRORS(lane), saturating */
#define HDQ_PATTERN_ERRORS_SHIFT 0u
#define HDQ_PATTERN_ERRORS_MASK  0x0000FFFFu

/* CONFIG_CORRECTIONS, configuration words corrected by the scrubber, saturating */
#define HDQ_CONFIG_CORRECTIONS_SHIFT 0u
#define HDQ_CONFIG_CORRECTIONS_MASK  0x0000FFFFu

/* SPEC_OVERRUNS, deferred spectrum swaps, saturating */
#define HDQ_SPEC_OVERRUNS_SHIFT 0u
#define HDQ_SPEC_OVERRUNS_MASK  0x0000FFFFu

/* SPEC_ERRORS, spectrum bank words with errors, each count saturating */
#define HDQ_SPEC_ERRORS_CORRECTED_SHIFT     0u
#define HDQ_SPEC_ERRORS_CORRECTED_MASK      0x0000FFFFu
#define HDQ_SPEC_ERRORS_UNCORRECTABLE_SHIFT 16u
#define HDQ_SPEC_ERRORS_UNCORRECTABLE_MASK  0xFFFF0000u

/* BURST_COUNT, burst triggers received with or without BURST_EN, saturating */
#define HDQ_BURST_COUNT_SHIFT 0u
#define HDQ_BURST_COUNT_MASK  0x0000FFFFu

/* SNAP_CAPTURES and SNAP_MISSED are 32-bit wrapping counts of snapshot candidates */
#define HDQ_SNAP_ERRORS_CORRECTED_SHIFT     0u
#define HDQ_SNAP_ERRORS_CORRECTED_MASK      0x0000FFFFu
#define HDQ_SNAP_ERRORS_UNCORRECTABLE_SHIFT 16u
#define HDQ_SNAP_ERRORS_UNCORRECTABLE_MASK  0xFFFF0000u

/*
 * Shadowed settings. A write lands in the shadow set and acts only after a
 * write of HDQ_COMMIT_GO to HDQ_COMMIT. A write whose field falls outside the
 * legal range below returns PSLVERR and changes nothing.
 */
#define HDQ_NORMAL_DEADTIME 0x080u
#define HDQ_SAT_HOLDOFF     0x084u
#define HDQ_MAX_DURATION    0x088u
#define HDQ_QUAL            0x08Cu
#define HDQ_FILTER          0x090u
#define HDQ_ENERGY          0x094u
#define HDQ_CFD             0x098u
#define HDQ_VETO            0x09Cu
#define HDQ_CPD_MASK        0x0A0u
#define HDQ_PAIR_WINDOW     0x0A4u
#define HDQ_LINK_BUDGET     0x0A8u
#define HDQ_BUDGET_BURST    0x0ACu
#define HDQ_MIN_RESERVE     0x0B0u
#define HDQ_SHARE           0x0B4u
#define HDQ_RAMP            0x0B8u
#define HDQ_LFSR_SEED       0x0BCu
#define HDQ_ENG_PERIOD      0x0C0u
#define HDQ_SPEC_CTRL       0x0C4u
#define HDQ_SPEC_PERIOD     0x0C8u
#define HDQ_SPEC_MASK       0x0CCu
#define HDQ_SPEC_BUDGET     0x0D0u
#define HDQ_SPEC_BURST      0x0D4u
#define HDQ_PAIR(pair)      (0x0E0u + 4u * (uint32_t)(pair))

/* NORMAL_DEADTIME, SAT_HOLDOFF and MAX_DURATION, in samples */
#define HDQ_NORMAL_DEADTIME_SHIFT 0u
#define HDQ_NORMAL_DEADTIME_MASK  0x0000FFFFu
#define HDQ_NORMAL_DEADTIME_MIN   16u
#define HDQ_NORMAL_DEADTIME_RESET 450u
#define HDQ_SAT_HOLDOFF_SHIFT     0u
#define HDQ_SAT_HOLDOFF_MASK      0x0000FFFFu
#define HDQ_SAT_HOLDOFF_MIN       1u
#define HDQ_SAT_HOLDOFF_RESET     7875u
#define HDQ_MAX_DURATION_SHIFT    0u
#define HDQ_MAX_DURATION_MASK     0x0000FFFFu
#define HDQ_MAX_DURATION_MIN      16u
#define HDQ_MAX_DURATION_RESET    15750u

/* QUAL */
#define HDQ_QUAL_RISE_QUAL_SHIFT 0u
#define HDQ_QUAL_RISE_QUAL_MASK  0x000000FFu
#define HDQ_QUAL_FALL_QUAL_SHIFT 8u
#define HDQ_QUAL_FALL_QUAL_MASK  0x0000FF00u
#define HDQ_QUAL_MIN             1u
#define HDQ_QUAL_RESET           0x00000C0Cu

/* FILTER */
#define HDQ_FILTER_FAST_SHIFT_SHIFT     0u
#define HDQ_FILTER_FAST_SHIFT_MASK      0x00000003u
#define HDQ_FILTER_BASELINE_SHIFT_SHIFT 4u
#define HDQ_FILTER_BASELINE_SHIFT_MASK  0x00000070u
#define HDQ_FILTER_BASELINE_SHIFT_MIN   3u
#define HDQ_FILTER_BASELINE_SHIFT_MAX   6u
#define HDQ_FILTER_BASELINE_SLEW_SHIFT  16u
#define HDQ_FILTER_BASELINE_SLEW_MASK   0xFFFF0000u
#define HDQ_FILTER_RESET                0x00100042u

/* ENERGY */
#define HDQ_ENERGY_PEAK_DELAY_SHIFT   0u
#define HDQ_ENERGY_PEAK_DELAY_MASK    0x000003FFu
#define HDQ_ENERGY_PEAK_DELAY_MIN     1u
#define HDQ_ENERGY_PILEUP_GUARD_SHIFT 16u
#define HDQ_ENERGY_PILEUP_GUARD_MASK  0x00FF0000u
#define HDQ_ENERGY_ENERGY_SHIFT_SHIFT 24u
#define HDQ_ENERGY_ENERGY_SHIFT_MASK  0x1F000000u
#define HDQ_ENERGY_RESET              0x06080028u

/* CFD */
#define HDQ_CFD_DELAY_SHIFT    0u
#define HDQ_CFD_DELAY_MASK     0x0000000Fu
#define HDQ_CFD_DELAY_MIN      1u
#define HDQ_CFD_FRACTION_SHIFT 4u
#define HDQ_CFD_FRACTION_MASK  0x00000070u
#define HDQ_CFD_FRACTION_MIN   1u
#define HDQ_CFD_WINDOW_SHIFT   8u
#define HDQ_CFD_WINDOW_MASK    0x0000FF00u
#define HDQ_CFD_ARM_SHIFT      16u
#define HDQ_CFD_ARM_MASK       0xFFFF0000u
#define HDQ_CFD_RESET          0x02001044u

/* VETO */
#define HDQ_VETO_WINDOW_SHIFT   0u
#define HDQ_VETO_WINDOW_MASK    0x000003FFu
#define HDQ_VETO_ACTION_SHIFT   16u
#define HDQ_VETO_ACTION_MASK    0x00010000u
#define HDQ_VETO_ACTION_FLAG    0u
#define HDQ_VETO_ACTION_DISCARD 1u
#define HDQ_VETO_RESET          0x00000000u

/* CPD_MASK and PAIR_WINDOW */
#define HDQ_CPD_MASK_SHIFT    0u
#define HDQ_CPD_MASK_MASK     0x0000FFFFu
#define HDQ_CPD_MASK_RESET    0x00000000u
#define HDQ_PAIR_WINDOW_SHIFT 0u
#define HDQ_PAIR_WINDOW_MASK  0x000000FFu
#define HDQ_PAIR_WINDOW_MAX   15u
#define HDQ_PAIR_WINDOW_RESET 4u

/* LINK_BUDGET in event words per 10 us, and BUDGET_BURST in credits */
#define HDQ_LINK_BUDGET_SHIFT  0u
#define HDQ_LINK_BUDGET_MASK   0x0000FFFFu
#define HDQ_LINK_BUDGET_MAX    4500u
#define HDQ_LINK_BUDGET_RESET  4500u
#define HDQ_BUDGET_BURST_SHIFT 0u
#define HDQ_BUDGET_BURST_MASK  0x0000FFFFu
#define HDQ_BUDGET_BURST_MIN   1u
#define HDQ_BUDGET_BURST_RESET 64u

/* MIN_RESERVE, SHARE and RAMP, in buffer entries */
#define HDQ_MIN_RESERVE_SHIFT 0u
#define HDQ_MIN_RESERVE_MASK  0x000001FFu
#define HDQ_MIN_RESERVE_MAX   256u
#define HDQ_MIN_RESERVE_RESET 16u
#define HDQ_SHARE_SHIFT       0u
#define HDQ_SHARE_MASK        0x00000FFFu
#define HDQ_SHARE_RESET       256u
#define HDQ_RAMP_SHIFT        0u
#define HDQ_RAMP_MASK         0x0000000Fu
#define HDQ_RAMP_MAX          12u
#define HDQ_RAMP_RESET        6u

/* LFSR_SEED and ENG_PERIOD (milliseconds) */
#define HDQ_LFSR_SEED_SHIFT  0u
#define HDQ_LFSR_SEED_MASK   0x0000FFFFu
#define HDQ_LFSR_SEED_RESET  0x0000ACE1u
#define HDQ_ENG_PERIOD_SHIFT 0u
#define HDQ_ENG_PERIOD_MASK  0x000003FFu
#define HDQ_ENG_PERIOD_MIN   1u
#define HDQ_ENG_PERIOD_MAX   1000u
#define HDQ_ENG_PERIOD_RESET 1000u

/*
 * Spectrum settings. The spectra unit takes SPEC_CTRL, SPEC_PERIOD, SPEC_MASK
 * and every CH_SPEC only when an integration opens, and the scheduler takes
 * SPEC_BUDGET and SPEC_BURST at its next packet boundary.
 */
#define HDQ_SPEC_CTRL_ENABLE_SHIFT 0u
#define HDQ_SPEC_CTRL_ENABLE_MASK  0x00000001u
#define HDQ_SPEC_CTRL_RESET        0x00000000u
#define HDQ_SPEC_PERIOD_SHIFT      0u
#define HDQ_SPEC_PERIOD_MASK       0x000003FFu
#define HDQ_SPEC_PERIOD_MIN        1u
#define HDQ_SPEC_PERIOD_MAX        1000u
#define HDQ_SPEC_PERIOD_RESET      1000u
#define HDQ_SPEC_MASK_SHIFT        0u
#define HDQ_SPEC_MASK_MASK         0x0000FFFFu
#define HDQ_SPEC_MASK_RESET        0x0000FFFFu
#define HDQ_SPEC_BUDGET_SHIFT      0u
#define HDQ_SPEC_BUDGET_MASK       0x0000FFFFu
#define HDQ_SPEC_BUDGET_MAX        4500u
#define HDQ_SPEC_BUDGET_RESET      4500u
#define HDQ_SPEC_BURST_SHIFT       0u
#define HDQ_SPEC_BURST_MASK        0x0000FFFFu
#define HDQ_SPEC_BURST_MIN         517u
#define HDQ_SPEC_BURST_RESET       1024u

/* PAIR(pair) */
#define HDQ_PAIR_HI_GAIN_SHIFT 0u
#define HDQ_PAIR_HI_GAIN_MASK  0x0000000Fu
#define HDQ_PAIR_LO_GAIN_SHIFT 4u
#define HDQ_PAIR_LO_GAIN_MASK  0x000000F0u
#define HDQ_PAIR_ENABLE_SHIFT  8u
#define HDQ_PAIR_ENABLE_MASK   0x00000100u
#define HDQ_PAIR_RESET         0x00000000u
/* A PAIR write is refused (PSLVERR) when it leaves an enabled pair with
   HI_GAIN == LO_GAIN, or a channel named by two enabled pairs of the shadow set. */

/*
 * Snapshot settings, shadowed. The snapshot unit takes every SNAP_ register when it
 * arms, and the scheduler takes WAVE_BUDGET and WAVE_BURST at its next packet boundary.
 * A COMMIT is refused (PSLVERR, nothing changes) when SNAP_LENGTH is odd or outside 2 to
 * 1024, SNAP_PRE is above 512 or above SNAP_LENGTH, SNAP_CTRL.MODE is 3, or MODE is not
 * OFF while no SNAP_CAPTURE is enabled.
 */
#define HDQ_SNAP_CAPTURE(capture) (0x300u + 4u * (uint32_t)(capture))
#define HDQ_SNAP_CTRL             0x310u
#define HDQ_SNAP_TRIG_MASK        0x314u
#define HDQ_SNAP_PRESCALE         0x318u
#define HDQ_SNAP_PRE              0x31Cu
#define HDQ_SNAP_LENGTH           0x320u
#define HDQ_WAVE_BUDGET           0x324u
#define HDQ_WAVE_BURST            0x328u

#define HDQ_SNAP_CAPTURE_CHANNEL_SHIFT 0u
#define HDQ_SNAP_CAPTURE_CHANNEL_MASK  0x0000000Fu
#define HDQ_SNAP_CAPTURE_ENABLE_SHIFT  8u
#define HDQ_SNAP_CAPTURE_ENABLE_MASK   0x00000100u
/* Reset value of SNAP_CAPTURE(c) is channel c, disabled */
#define HDQ_SNAP_CAPTURE_RESET(capture) ((uint32_t)(capture))

#define HDQ_SNAP_CTRL_MODE_SHIFT       0u
#define HDQ_SNAP_CTRL_MODE_MASK        0x00000003u
#define HDQ_SNAP_MODE_OFF              0u
#define HDQ_SNAP_MODE_SINGLE           1u
#define HDQ_SNAP_MODE_CONTINUOUS       2u
#define HDQ_SNAP_CTRL_TAP_SHIFT        4u
#define HDQ_SNAP_CTRL_TAP_MASK         0x00000030u
#define HDQ_SNAP_TAP_RAW               0u
#define HDQ_SNAP_TAP_BASELINE_SUB      1u
#define HDQ_SNAP_TAP_FAST              2u
#define HDQ_SNAP_TAP_SHAPED            3u
#define HDQ_SNAP_CTRL_BURST_SHIFT      8u
#define HDQ_SNAP_CTRL_BURST_MASK       0x00000100u
#define HDQ_SNAP_CTRL_RESET            0x00000000u

#define HDQ_SNAP_TRIG_MASK_SHIFT 0u
#define HDQ_SNAP_TRIG_MASK_MASK  0x0000FFFFu
#define HDQ_SNAP_TRIG_MASK_RESET 0x00000000u
#define HDQ_SNAP_PRESCALE_SHIFT  0u
#define HDQ_SNAP_PRESCALE_MASK   0x0000FFFFu
#define HDQ_SNAP_PRESCALE_MIN    1u
#define HDQ_SNAP_PRESCALE_RESET  1u
#define HDQ_SNAP_PRE_SHIFT       0u
#define HDQ_SNAP_PRE_MASK        0x000003FFu
#define HDQ_SNAP_PRE_MAX         512u
#define HDQ_SNAP_PRE_RESET       256u
#define HDQ_SNAP_LENGTH_SHIFT    0u
#define HDQ_SNAP_LENGTH_MASK     0x000007FFu
#define HDQ_SNAP_LENGTH_MIN      2u
#define HDQ_SNAP_LENGTH_MAX      1024u
#define HDQ_SNAP_LENGTH_RESET    1024u
#define HDQ_WAVE_BUDGET_SHIFT    0u
#define HDQ_WAVE_BUDGET_MASK     0x0000FFFFu
#define HDQ_WAVE_BUDGET_MAX      4500u
#define HDQ_WAVE_BUDGET_RESET    4500u
#define HDQ_WAVE_BURST_SHIFT     0u
#define HDQ_WAVE_BURST_MASK      0x0000FFFFu
#define HDQ_WAVE_BURST_MIN       517u
#define HDQ_WAVE_BURST_RESET     1024u

/* Channel registers, all shadowed. CH_SPEC acts like the settings outside the lanes. */
#define HDQ_CHANNEL_BASE   0x100u
#define HDQ_CHANNEL_STRIDE 0x020u
#define HDQ_CH_REG(channel, offset) \
  (HDQ_CHANNEL_BASE + HDQ_CHANNEL_STRIDE * (uint32_t)(channel) + (offset))
#define HDQ_CH_THR(channel)   HDQ_CH_REG(channel, 0x00u)
#define HDQ_CH_MODE(channel)  HDQ_CH_REG(channel, 0x04u)
#define HDQ_CH_TRIM(channel)  HDQ_CH_REG(channel, 0x08u)
#define HDQ_CH_SHAPE(channel) HDQ_CH_REG(channel, 0x0Cu)
#define HDQ_CH_PZ(channel)    HDQ_CH_REG(channel, 0x10u)
#define HDQ_CH_SPEC(channel)  HDQ_CH_REG(channel, 0x14u)

/* CH_THR, two signed 16-bit thresholds in ADC counts */
#define HDQ_CH_THR_LO_SHIFT 0u
#define HDQ_CH_THR_LO_MASK  0x0000FFFFu
#define HDQ_CH_THR_HI_SHIFT 16u
#define HDQ_CH_THR_HI_MASK  0xFFFF0000u
#define HDQ_CH_THR_RESET    0x00400028u

/* CH_MODE */
#define HDQ_CH_MODE_MODE_SHIFT   0u
#define HDQ_CH_MODE_MODE_MASK    0x00000001u
#define HDQ_CH_MODE_BASELINE_SUB 0u
#define HDQ_CH_MODE_FIXED        1u
#define HDQ_CH_MODE_INVERT_SHIFT 1u
#define HDQ_CH_MODE_INVERT_MASK  0x00000002u
#define HDQ_CH_MODE_ENABLE_SHIFT 2u
#define HDQ_CH_MODE_ENABLE_MASK  0x00000004u
#define HDQ_CH_MODE_RESET        0x00000004u

/* CH_TRIM, signed 14-bit offset */
#define HDQ_CH_TRIM_SHIFT 0u
#define HDQ_CH_TRIM_MASK  0x00003FFFu
#define HDQ_CH_TRIM_RESET 0x00000000u

/* CH_SHAPE */
#define HDQ_CH_SHAPE_RISE_SHIFT     0u
#define HDQ_CH_SHAPE_RISE_MASK      0x000000FFu
#define HDQ_CH_SHAPE_RISE_MIN       1u
#define HDQ_CH_SHAPE_RISE_MAX       128u
#define HDQ_CH_SHAPE_FLAT_SHIFT     8u
#define HDQ_CH_SHAPE_FLAT_MASK      0x0000FF00u
#define HDQ_CH_SHAPE_FLAT_MAX       128u
#define HDQ_CH_SHAPE_PZ_SHIFT_SHIFT 16u
#define HDQ_CH_SHAPE_PZ_SHIFT_MASK  0x000F0000u
#define HDQ_CH_SHAPE_RESET          0x00001020u

/* CH_PZ */
#define HDQ_CH_PZ_M_SHIFT 0u
#define HDQ_CH_PZ_M_MASK  0x0000FFFFu
#define HDQ_CH_PZ_RESET   0x00000000u

/* CH_SPEC, the bin map of the channel's spectrum */
#define HDQ_CH_SPEC_OFFSET_SHIFT 0u
#define HDQ_CH_SPEC_OFFSET_MASK  0x0000FFFFu
#define HDQ_CH_SPEC_SHIFT_SHIFT  16u
#define HDQ_CH_SPEC_SHIFT_MASK   0x000F0000u
#define HDQ_CH_SPEC_RESET        0x00070000u

/*
 * Counters, read-only. A read of HDQ_FLUX(channel) latches the channel's whole
 * group, and later reads of the same channel's counters return the latched
 * values until the next FLUX read.
 */
#define HDQ_COUNTER_BASE   0x400u
#define HDQ_COUNTER_STRIDE 0x040u
#define HDQ_COUNTER(channel, offset) \
  (HDQ_COUNTER_BASE + HDQ_COUNTER_STRIDE * (uint32_t)(channel) + (offset))
#define HDQ_FLUX(channel)      HDQ_COUNTER(channel, 0x00u)
#define HDQ_LOST(channel)      HDQ_COUNTER(channel, 0x04u)
#define HDQ_SENT(channel)      HDQ_COUNTER(channel, 0x08u)
#define HDQ_RESIDENT(channel)  HDQ_COUNTER(channel, 0x0Cu)
#define HDQ_LIVE(channel)      HDQ_COUNTER(channel, 0x10u)
#define HDQ_NORMAL(channel)    HDQ_COUNTER(channel, 0x14u)
#define HDQ_ULTRAWIDE(channel) HDQ_COUNTER(channel, 0x18u)
#define HDQ_SATURATED(channel) HDQ_COUNTER(channel, 0x1Cu)
#define HDQ_PILEUP(channel)    HDQ_COUNTER(channel, 0x20u)
#define HDQ_MERGED(channel)    HDQ_COUNTER(channel, 0x24u)
#define HDQ_VETOED(channel)    HDQ_COUNTER(channel, 0x28u)
#define HDQ_BASELINE(channel)  HDQ_COUNTER(channel, 0x2Cu)

/* Access, with base the address at which the block is mapped */
static inline uint32_t hdq_read(uintptr_t base, uint32_t offset)
{
  return *(volatile const uint32_t *)(base + offset);
}

static inline void hdq_write(uintptr_t base, uint32_t offset, uint32_t value)
{
  *(volatile uint32_t *)(base + offset) = value;
}

/* Register values built from their fields */
static inline uint32_t hdq_ch_thr(int16_t lo, int16_t hi)
{
  return HDQ_FIELD(HDQ_CH_THR_LO, (uint16_t)lo) | HDQ_FIELD(HDQ_CH_THR_HI, (uint16_t)hi);
}

static inline uint32_t hdq_ch_mode(uint32_t mode, uint32_t invert, uint32_t enable)
{
  return HDQ_FIELD(HDQ_CH_MODE_MODE, mode) | HDQ_FIELD(HDQ_CH_MODE_INVERT, invert) |
         HDQ_FIELD(HDQ_CH_MODE_ENABLE, enable);
}

static inline uint32_t hdq_ch_trim(int16_t offset)
{
  return HDQ_FIELD(HDQ_CH_TRIM, (uint16_t)offset);
}

static inline uint32_t hdq_ch_shape(uint32_t rise, uint32_t flat, uint32_t pz_shift)
{
  return HDQ_FIELD(HDQ_CH_SHAPE_RISE, rise) | HDQ_FIELD(HDQ_CH_SHAPE_FLAT, flat) |
         HDQ_FIELD(HDQ_CH_SHAPE_PZ_SHIFT, pz_shift);
}

static inline uint32_t hdq_qual(uint32_t rise_qual, uint32_t fall_qual)
{
  return HDQ_FIELD(HDQ_QUAL_RISE_QUAL, rise_qual) | HDQ_FIELD(HDQ_QUAL_FALL_QUAL, fall_qual);
}

static inline uint32_t hdq_ch_spec(uint32_t offset, uint32_t shift)
{
  return HDQ_FIELD(HDQ_CH_SPEC_OFFSET, offset) | HDQ_FIELD(HDQ_CH_SPEC_SHIFT, shift);
}

static inline uint32_t hdq_snap_capture(uint32_t channel, uint32_t enable)
{
  return HDQ_FIELD(HDQ_SNAP_CAPTURE_CHANNEL, channel) | HDQ_FIELD(HDQ_SNAP_CAPTURE_ENABLE, enable);
}

static inline uint32_t hdq_snap_ctrl(uint32_t mode, uint32_t tap, uint32_t burst)
{
  return HDQ_FIELD(HDQ_SNAP_CTRL_MODE, mode) | HDQ_FIELD(HDQ_SNAP_CTRL_TAP, tap) |
         HDQ_FIELD(HDQ_SNAP_CTRL_BURST, burst);
}

static inline uint32_t hdq_pair(uint32_t hi_gain, uint32_t lo_gain, uint32_t enable)
{
  return HDQ_FIELD(HDQ_PAIR_HI_GAIN, hi_gain) | HDQ_FIELD(HDQ_PAIR_LO_GAIN, lo_gain) |
         HDQ_FIELD(HDQ_PAIR_ENABLE, enable);
}

/* BASELINE(channel) as a signed count */
static inline int16_t hdq_baseline(uint32_t word)
{
  return (int16_t)(uint16_t)(word & 0xFFFFu);
}

#ifdef __cplusplus
}
#endif

#endif /* HDQ_REGS_H */

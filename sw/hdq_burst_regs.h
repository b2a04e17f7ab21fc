/* Hawkesbury-DAQ burst trigger block register map, as flight software sees it over APB4 */
#ifndef HDQ_BURST_REGS_H
#define HDQ_BURST_REGS_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define HDQ_BURST_NUM_INSTANCES 4u
#define HDQ_BURST_NUM_BANDS     4u
#define HDQ_BURST_NUM_LEVELS    10u
#define HDQ_BURST_NUM_RANGES    4u

/* Field helpers: HDQ_BURST_FIELD(HDQ_BURST_AVERAGE_TAU, 8) places a value, HDQ_BURST_GET reads */
#define HDQ_BURST_FIELD(field, value) ((((uint32_t)(value)) << field##_SHIFT) & field##_MASK)
#define HDQ_BURST_GET(field, word)    ((((uint32_t)(word)) & field##_MASK) >> field##_SHIFT)

/* Status and control */
#define HDQ_BURST_ID                 0x000u
#define HDQ_BURST_VERSION            0x004u
#define HDQ_BURST_CTRL               0x008u
#define HDQ_BURST_COMMIT             0x00Cu
#define HDQ_BURST_STATUS             0x010u
#define HDQ_BURST_IRQ_STATUS         0x014u
#define HDQ_BURST_IRQ_MASK           0x018u
#define HDQ_BURST_BIN_NUMBER         0x01Cu
#define HDQ_BURST_INST_STATE         0x020u
#define HDQ_BURST_TRIGGERS           0x024u
#define HDQ_BURST_SATURATED_BINS     0x028u
#define HDQ_BURST_CONFIG_CORRECTIONS 0x02Cu
#define HDQ_BURST_REC_BIN            0x030u
#define HDQ_BURST_REC_INFO           0x034u
#define HDQ_BURST_REC_S(instance)    (0x040u + 8u * (uint32_t)(instance))
#define HDQ_BURST_REC_B(instance)    (0x044u + 8u * (uint32_t)(instance))

#define HDQ_BURST_ID_VALUE      0x48444254u
#define HDQ_BURST_VERSION_VALUE 0x00010200u

/* CTRL */
#define HDQ_BURST_CTRL_ENABLE_SHIFT 0u
#define HDQ_BURST_CTRL_ENABLE_MASK  0x00000001u
#define HDQ_BURST_CTRL_RESET        0x00000000u

/* COMMIT, refused (PSLVERR) while LATCH is below a level enabled in TESTS */
#define HDQ_BURST_COMMIT_GO 0x00000001u

/* STATUS */
#define HDQ_BURST_STATUS_ENABLED        0x00000001u
#define HDQ_BURST_STATUS_COMMIT_PENDING 0x00000002u
#define HDQ_BURST_STATUS_FROZEN         0x00000004u
#define HDQ_BURST_STATUS_HOLDOFF        0x00000008u

/* IRQ_STATUS (write one to clear) and IRQ_MASK */
#define HDQ_BURST_IRQ_TRIGGER      0x00000001u
#define HDQ_BURST_IRQ_SATURATED    0x00000002u
#define HDQ_BURST_IRQ_CONFIG_UPSET 0x00000004u
#define HDQ_BURST_IRQ_ALL          0x00000007u
#define HDQ_BURST_IRQ_STATUS_RESET 0x00000000u
#define HDQ_BURST_IRQ_MASK_RESET   0x00000000u

/* INST_STATE, one bit an instance in each field */
#define HDQ_BURST_INST_STATE_READY_SHIFT           0u
#define HDQ_BURST_INST_STATE_READY_MASK            0x0000000Fu
#define HDQ_BURST_INST_STATE_WARMING_SHIFT         4u
#define HDQ_BURST_INST_STATE_WARMING_MASK          0x000000F0u
#define HDQ_BURST_INST_STATE_RESTART_PENDING_SHIFT 8u
#define HDQ_BURST_INST_STATE_RESTART_PENDING_MASK  0x00000F00u
#define HDQ_BURST_INST_STATE_LIVE_SHIFT            12u
#define HDQ_BURST_INST_STATE_LIVE_MASK             0x0000F000u

/* TRIGGERS and SATURATED_BINS, saturating 32-bit counts */
#define HDQ_BURST_COUNT_MAX 0xFFFFFFFFu

/* CONFIG_CORRECTIONS, settings words corrected by the scrubber, saturating */
#define HDQ_BURST_CONFIG_CORRECTIONS_SHIFT 0u
#define HDQ_BURST_CONFIG_CORRECTIONS_MASK  0x0000FFFFu

/* REC_INFO, the last trigger */
#define HDQ_BURST_REC_INFO_NUMBER_SHIFT    0u
#define HDQ_BURST_REC_INFO_NUMBER_MASK     0x000000FFu
#define HDQ_BURST_REC_INFO_LEVEL_SHIFT     8u
#define HDQ_BURST_REC_INFO_LEVEL_MASK      0x00000F00u
#define HDQ_BURST_REC_INFO_RANGE_SHIFT     12u
#define HDQ_BURST_REC_INFO_RANGE_MASK      0x00003000u
#define HDQ_BURST_REC_INFO_INSTANCES_SHIFT 16u
#define HDQ_BURST_REC_INFO_INSTANCES_MASK  0x000F0000u

/* REC_S(instance) and REC_B(instance), S and B of the firing test */
#define HDQ_BURST_REC_SUM_SHIFT 0u
#define HDQ_BURST_REC_SUM_MASK  0x07FFFFFFu

/*
 * Shadowed settings. A write lands in the shadow set, reads return the shadow
 * set, and a write of HDQ_BURST_COMMIT_GO to HDQ_BURST_COMMIT makes the set
 * active at the next bin boundary, or at once while the block is disabled. A
 * write whose field falls outside the legal range below returns PSLVERR and
 * changes nothing. BIN_CYCLES, BANDS, CH_MASK, COUNTING and AVERAGE restart
 * every history when a commit changes them.
 */
#define HDQ_BURST_BIN_CYCLES        0x080u
#define HDQ_BURST_BANDS             0x084u
#define HDQ_BURST_CH_MASK(instance) (0x088u + 4u * ((uint32_t)(instance) >> 1))
#define HDQ_BURST_COUNTING          0x090u
#define HDQ_BURST_AVERAGE           0x094u
#define HDQ_BURST_TESTS             0x098u
#define HDQ_BURST_RANGES            0x09Cu
#define HDQ_BURST_MIN_EXCESS        0x0A0u
#define HDQ_BURST_HOLDOFF           0x0A4u
#define HDQ_BURST_K2(level)         (0x0C0u + 4u * (uint32_t)(level))

/* BIN_CYCLES, in clock cycles (7,200,000 is 16 ms at 450 MHz) */
#define HDQ_BURST_BIN_CYCLES_SHIFT 0u
#define HDQ_BURST_BIN_CYCLES_MASK  0x00FFFFFFu
#define HDQ_BURST_BIN_CYCLES_MIN   4096u
#define HDQ_BURST_BIN_CYCLES_MAX   8388608u
#define HDQ_BURST_BIN_CYCLES_RESET 7200000u

/* BANDS, three edges in spectrum bins */
#define HDQ_BURST_BANDS_EDGE1_SHIFT 0u
#define HDQ_BURST_BANDS_EDGE1_MASK  0x000001FFu
#define HDQ_BURST_BANDS_EDGE2_SHIFT 10u
#define HDQ_BURST_BANDS_EDGE2_MASK  0x0007FC00u
#define HDQ_BURST_BANDS_EDGE3_SHIFT 20u
#define HDQ_BURST_BANDS_EDGE3_MASK  0x1FF00000u
#define HDQ_BURST_BANDS_RESET       0x08008008u

/* CH_MASK(instance), one bit a channel, even instances in the low half of the word */
#define HDQ_BURST_CH_MASK_SHIFT(instance) (16u * ((uint32_t)(instance) & 1u))
#define HDQ_BURST_CH_MASK_CHANNELS        0x0000FFFFu
#define HDQ_BURST_CH_MASK_RESET           0xFFFFFFFFu

/* COUNTING */
#define HDQ_BURST_COUNTING_EXCLUDE_VETO_SHIFT 0u
#define HDQ_BURST_COUNTING_EXCLUDE_VETO_MASK  0x00000001u
#define HDQ_BURST_COUNTING_RESET              0x00000001u

/* AVERAGE */
#define HDQ_BURST_AVERAGE_TAU_SHIFT   0u
#define HDQ_BURST_AVERAGE_TAU_MASK    0x0000000Fu
#define HDQ_BURST_AVERAGE_TAU_MAX     12u
#define HDQ_BURST_AVERAGE_LATCH_SHIFT 8u
#define HDQ_BURST_AVERAGE_LATCH_MASK  0x00000F00u
#define HDQ_BURST_AVERAGE_LATCH_MAX   12u
#define HDQ_BURST_AVERAGE_RESET       0x00000908u

/* TESTS */
#define HDQ_BURST_TESTS_LEVEL_EN_SHIFT      0u
#define HDQ_BURST_TESTS_LEVEL_EN_MASK       0x000003FFu
#define HDQ_BURST_TESTS_RANGE_EN_SHIFT      16u
#define HDQ_BURST_TESTS_RANGE_EN_MASK       0x000F0000u
#define HDQ_BURST_TESTS_INST_EN_SHIFT       24u
#define HDQ_BURST_TESTS_INST_EN_MASK        0x0F000000u
#define HDQ_BURST_TESTS_MIN_DETECTORS_SHIFT 28u
#define HDQ_BURST_TESTS_MIN_DETECTORS_MASK  0x70000000u
#define HDQ_BURST_TESTS_MIN_DETECTORS_MIN   1u
#define HDQ_BURST_TESTS_MIN_DETECTORS_MAX   4u
#define HDQ_BURST_TESTS_RESET               0x2F0F03FFu

/* RANGES, a band mask of four bits for each range */
#define HDQ_BURST_RANGES_SHIFT(range) (4u * (uint32_t)(range))
#define HDQ_BURST_RANGES_BANDS_MASK   0x0000000Fu
#define HDQ_BURST_RANGES_RESET        0x0000FE62u

/* MIN_EXCESS in counts, HOLDOFF in bins */
#define HDQ_BURST_MIN_EXCESS_SHIFT 0u
#define HDQ_BURST_MIN_EXCESS_MASK  0x0000FFFFu
#define HDQ_BURST_MIN_EXCESS_RESET 16u
#define HDQ_BURST_HOLDOFF_SHIFT    0u
#define HDQ_BURST_HOLDOFF_MASK     0x0000FFFFu
#define HDQ_BURST_HOLDOFF_RESET    256u

/* K2(level), unsigned with four fraction bits */
#define HDQ_BURST_K2_SHIFT 0u
#define HDQ_BURST_K2_MASK  0x00000FFFu
#define HDQ_BURST_K2_RESET 400u

/* Access, with base the address at which the block is mapped */
static inline uint32_t hdq_burst_read(uintptr_t base, uint32_t offset)
{
  return *(volatile const uint32_t *)(base + offset);
}

static inline void hdq_burst_write(uintptr_t base, uint32_t offset, uint32_t value)
{
  *(volatile uint32_t *)(base + offset) = value;
}

/* Register values built from their fields */
static inline uint32_t hdq_burst_bands(uint32_t edge1, uint32_t edge2, uint32_t edge3)
{
  return HDQ_BURST_FIELD(HDQ_BURST_BANDS_EDGE1, edge1) |
         HDQ_BURST_FIELD(HDQ_BURST_BANDS_EDGE2, edge2) |
         HDQ_BURST_FIELD(HDQ_BURST_BANDS_EDGE3, edge3);
}

static inline uint32_t hdq_burst_average(uint32_t tau, uint32_t latch)
{
  return HDQ_BURST_FIELD(HDQ_BURST_AVERAGE_TAU, tau) |
         HDQ_BURST_FIELD(HDQ_BURST_AVERAGE_LATCH, latch);
}

static inline uint32_t hdq_burst_tests(uint32_t level_en, uint32_t range_en, uint32_t inst_en,
                                       uint32_t min_detectors)
{
  return HDQ_BURST_FIELD(HDQ_BURST_TESTS_LEVEL_EN, level_en) |
         HDQ_BURST_FIELD(HDQ_BURST_TESTS_RANGE_EN, range_en) |
         HDQ_BURST_FIELD(HDQ_BURST_TESTS_INST_EN, inst_en) |
         HDQ_BURST_FIELD(HDQ_BURST_TESTS_MIN_DETECTORS, min_detectors);
}

static inline uint32_t hdq_burst_ranges(uint32_t range0, uint32_t range1, uint32_t range2,
                                        uint32_t range3)
{
  return ((range0 & HDQ_BURST_RANGES_BANDS_MASK) << HDQ_BURST_RANGES_SHIFT(0)) |
         ((range1 & HDQ_BURST_RANGES_BANDS_MASK) << HDQ_BURST_RANGES_SHIFT(1)) |
         ((range2 & HDQ_BURST_RANGES_BANDS_MASK) << HDQ_BURST_RANGES_SHIFT(2)) |
         ((range3 & HDQ_BURST_RANGES_BANDS_MASK) << HDQ_BURST_RANGES_SHIFT(3));
}

/* Highest level enabled in a TESTS value, or -1 with none, which LATCH must not be below */
static inline int hdq_burst_highest_level(uint32_t tests)
{
  uint32_t levels = HDQ_BURST_GET(HDQ_BURST_TESTS_LEVEL_EN, tests);
  int level = -1;
  while (levels != 0u) {
    levels >>= 1;
    level++;
  }
  return level;
}

#ifdef __cplusplus
}
#endif

#endif /* HDQ_BURST_REGS_H */

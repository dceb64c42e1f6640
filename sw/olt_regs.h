/* Olot-GNSS register map and record layouts */

#ifndef OLT_REGS_H
#define OLT_REGS_H

#include <stdint.h>

/* Sizes */
#define OLT_NUM_CHANNELS 96u
#define OLT_NUM_LANES 8u
#define OLT_NUM_SLOTS 12u
#define OLT_NUM_BANDS 2u
#define OLT_FRAME_LATENCY 24u
#define OLT_CTRL_LATENCY 2u
#define OLT_START_LEAD_MIN 128u
#define OLT_MAX_CODE_RATE 0x428F5C28u

/* Unit bases (byte offsets on the APB) */
#define OLT_REGS_BASE 0x00000u
#define OLT_TIME_BASE 0x00100u
#define OLT_DMA_BASE 0x00200u
#define OLT_DFE0_BASE 0x00300u
#define OLT_DFE1_BASE 0x00400u
#define OLT_ACQ_BASE 0x00500u
#define OLT_CTX_BASE 0x00600u
#define OLT_LOOP_BASE 0x00700u
#define OLT_DESC_BASE 0x01000u
#define OLT_DESC_STRIDE 0x00080u
#define OLT_CODE_RAM_BASE 0x10000u

/* Global registers */
#define OLT_ID 0x000u
#define OLT_ID_VALUE 0x4F4C5401u
#define OLT_CTRL 0x004u
#define OLT_CTRL_ENABLE (1u << 0)
#define OLT_SOFT_RESET 0x008u
#define OLT_IRQ_STATUS 0x00Cu
#define OLT_IRQ_ENABLE 0x010u

/* Soft reset bits */
#define OLT_SRST_TRACK (1u << 0)
#define OLT_SRST_ACQ (1u << 1)
#define OLT_SRST_DUMP_RING (1u << 2)
#define OLT_SRST_MEAS_RING (1u << 3)

/* Interrupt status and enable bits */
#define OLT_IRQ_SLIP (1u << 0)
#define OLT_IRQ_LATE_START (1u << 1)
#define OLT_IRQ_DUMP_RING (1u << 2)
#define OLT_IRQ_MEAS_RING (1u << 3)
#define OLT_IRQ_DUMP_ERROR (1u << 4)
#define OLT_IRQ_MEAS_ERROR (1u << 5)
#define OLT_IRQ_EPOCH_DROP (1u << 6)
#define OLT_IRQ_ACQ_DONE (1u << 7)
#define OLT_IRQ_HANDOFF_FAIL (1u << 8)
#define OLT_IRQ_HIST0 (1u << 9)
#define OLT_IRQ_HIST1 (1u << 10)
#define OLT_IRQ_TIME_MARK (1u << 11)
#define OLT_IRQ_DUMP_DROP (1u << 12)
#define OLT_IRQ_REFUSED (1u << 13)
#define OLT_IRQ_ALL 0x3FFFu

/* Time base */
#define OLT_COUNT_LO 0x100u
#define OLT_COUNT_HI 0x104u
#define OLT_SLIP_COUNT 0x108u
#define OLT_SLIP_COUNT_BAND0_SHIFT 0u
#define OLT_SLIP_COUNT_BAND0_MASK 0x0000FFFFu
#define OLT_SLIP_COUNT_BAND1_SHIFT 16u
#define OLT_SLIP_COUNT_BAND1_MASK 0xFFFF0000u
#define OLT_EPOCH_START_LO 0x110u
#define OLT_EPOCH_START_HI 0x114u
#define OLT_EPOCH_PERIOD 0x118u
#define OLT_EPOCH_PERIOD_MIN 400000u
#define OLT_EPOCH_PERIOD_MAX 40000000u
#define OLT_EPOCH_CTRL 0x11Cu
#define OLT_EPOCH_CTRL_ENABLE (1u << 0)

/* PPS and time mark */
#define OLT_PPS_START_LO 0x120u
#define OLT_PPS_START_HI 0x124u
#define OLT_PPS_PERIOD 0x128u
#define OLT_PPS_WIDTH 0x12Cu
#define OLT_PPS_CTRL 0x130u
#define OLT_PPS_CTRL_ENABLE (1u << 0)
#define OLT_PPS_CTRL_SLOT_SHIFT 8u
#define OLT_PPS_CTRL_SLOT_MASK 0x00000F00u
#define OLT_TM_STATUS 0x134u
#define OLT_TM_STATUS_VALID (1u << 0)
#define OLT_TM_STATUS_OVERRUN (1u << 1)
#define OLT_TM_STATUS_SLOT_SHIFT 8u
#define OLT_TM_STATUS_SLOT_MASK 0x00000F00u
#define OLT_TM_COUNT_LO 0x138u
#define OLT_TM_COUNT_HI 0x13Cu

/* DMA rings: dump ring at 0x200, measurement ring at 0x240 */
#define OLT_DUMP_RING 0x200u
#define OLT_MEAS_RING 0x240u
#define OLT_RING_BASE_LO 0x00u
#define OLT_RING_BASE_LO_MASK 0xFFFFFFC0u
#define OLT_RING_BASE_HI 0x04u
#define OLT_RING_BASE_HI_MASK 0x000000FFu
#define OLT_RING_SIZE 0x08u
#define OLT_RING_SIZE_MIN 2u
#define OLT_RING_SIZE_MAX 65535u
#define OLT_RING_WR_IDX 0x0Cu
#define OLT_RING_RD_IDX 0x10u
#define OLT_RING_CTRL 0x14u
#define OLT_RING_CTRL_ENABLE (1u << 0)
#define OLT_RING_CTRL_IRQ_COUNT_SHIFT 8u
#define OLT_RING_CTRL_IRQ_COUNT_MASK 0x0000FF00u
#define OLT_RING_IRQ_TIMEOUT 0x18u
#define OLT_RING_STATUS 0x1Cu
#define OLT_RING_STATUS_ERROR (1u << 0)
#define OLT_RING_STATUS_HALTED (1u << 1)
#define OLT_RING_STATUS_BRESP_SHIFT 2u
#define OLT_RING_STATUS_BRESP_MASK 0x0000000Cu
#define OLT_RING_DROP_COUNT 0x20u

/* Front end, offsets from OLT_DFE0_BASE or OLT_DFE1_BASE */
#define OLT_DFE_BASE(band) (OLT_DFE0_BASE + 0x100u * (uint32_t)(band))
#define OLT_DC_CTRL 0x00u
#define OLT_DC_CTRL_ENABLE (1u << 0)
#define OLT_DC_CTRL_SHIFT_SHIFT 8u
#define OLT_DC_CTRL_SHIFT_MASK 0x00001F00u
#define OLT_DC_EST_I 0x04u
#define OLT_DC_EST_Q 0x08u
#define OLT_BLANK_CTRL 0x10u
#define OLT_BLANK_CTRL_ENABLE (1u << 0)
#define OLT_BLANK_CTRL_THRESH_SHIFT 16u
#define OLT_BLANK_CTRL_THRESH_MASK 0x0FFF0000u
#define OLT_BLANK_HOLDOFF 0x14u
#define OLT_BLANK_HOLDOFF_MASK 0x0000FFFFu
#define OLT_BLANK_COUNT 0x18u
#define OLT_NOTCH_BASE(section) (0x20u + 0x10u * (uint32_t)(section))
#define OLT_NOTCH_CTRL 0x00u
#define OLT_NOTCH_CTRL_ENABLE (1u << 0)
#define OLT_NOTCH_CTRL_ADAPT (1u << 1)
#define OLT_NOTCH_CTRL_RHO_SHIFT_SHIFT 8u
#define OLT_NOTCH_CTRL_RHO_SHIFT_MASK 0x00000F00u
#define OLT_NOTCH_STEP 0x04u
#define OLT_NOTCH_STEP_MASK 0x0000FFFFu
#define OLT_NOTCH_PHASE 0x08u
#define OLT_NOTCH_PHASE_MASK 0x00FFFFFFu
#define OLT_NOTCH_COEF 0x0Cu
#define OLT_NOTCH_COEF_C_SHIFT 0u
#define OLT_NOTCH_COEF_C_MASK 0x0000FFFFu
#define OLT_NOTCH_COEF_S_SHIFT 16u
#define OLT_NOTCH_COEF_S_MASK 0xFFFF0000u
#define OLT_REQ_THRESH 0x40u
#define OLT_REQ_THRESH_T1_SHIFT 0u
#define OLT_REQ_THRESH_T1_MASK 0x000003FFu
#define OLT_REQ_THRESH_T2_SHIFT 10u
#define OLT_REQ_THRESH_T2_MASK 0x000FFC00u
#define OLT_REQ_THRESH_T3_SHIFT 20u
#define OLT_REQ_THRESH_T3_MASK 0x3FF00000u
#define OLT_HIST_CTRL 0x50u
#define OLT_HIST_CTRL_ENABLE (1u << 0)
#define OLT_HIST_SEQ 0x54u
#define OLT_HIST_BIN(bin) (0x60u + 4u * (uint32_t)(bin))
#define OLT_HIST_BIN_I_SHIFT 0u
#define OLT_HIST_BIN_I_MASK 0x0000FFFFu
#define OLT_HIST_BIN_Q_SHIFT 16u
#define OLT_HIST_BIN_Q_MASK 0xFFFF0000u

/* Acquisition */
#define OLT_ACQ_CMD 0x500u
#define OLT_ACQ_CMD_START (1u << 0)
#define OLT_ACQ_CFG 0x504u
#define OLT_ACQ_CFG_BAND (1u << 0)
#define OLT_ACQ_CFG_CODE_SRC (1u << 1)
#define OLT_ACQ_CFG_BOC (1u << 2)
#define OLT_ACQ_CFG_HO_EN (1u << 3)
#define OLT_ACQ_CFG_SHIFT_SHIFT 4u
#define OLT_ACQ_CFG_SHIFT_MASK 0x00000070u
#define OLT_ACQ_CFG_MEM_SLOT_SHIFT 8u
#define OLT_ACQ_CFG_MEM_SLOT_MASK 0x00003F00u
#define OLT_ACQ_CODE_LEN 0x508u
#define OLT_ACQ_CODE_LEN_MASK 0x00003FFFu
#define OLT_ACQ_LFSR1_TAPS 0x50Cu
#define OLT_ACQ_LFSR1_INIT 0x510u
#define OLT_ACQ_LFSR2_TAPS 0x514u
#define OLT_ACQ_LFSR2_INIT 0x518u
#define OLT_PREWIPE_RATE 0x51Cu
#define OLT_RESAMPLE_RATE 0x520u
#define OLT_BIN_CENTRE 0x524u
#define OLT_BIN_STEP 0x528u
#define OLT_ACQ_DWELL 0x52Cu
#define OLT_ACQ_DWELL_NUM_BINS_SHIFT 0u
#define OLT_ACQ_DWELL_NUM_BINS_MASK 0x000000FFu
#define OLT_ACQ_DWELL_COH_LEN_SHIFT 8u
#define OLT_ACQ_DWELL_COH_LEN_MASK 0x00000F00u
#define OLT_ACQ_DWELL_NCOH_SHIFT 16u
#define OLT_ACQ_DWELL_NCOH_MASK 0x001F0000u
#define OLT_ACQ_DETECT 0x530u
#define OLT_ACQ_DETECT_THRESH_SHIFT 0u
#define OLT_ACQ_DETECT_THRESH_MASK 0x0000FFFFu
#define OLT_ACQ_DETECT_EXCL_SHIFT 16u
#define OLT_ACQ_DETECT_EXCL_MASK 0x007F0000u
#define OLT_HO_SIGNAL 0x534u
#define OLT_HO_SIGNAL_DISC (1u << 0)
#define OLT_HO_SIGNAL_SEC_LEN_SHIFT 4u
#define OLT_HO_SIGNAL_SEC_LEN_MASK 0x00007FF0u
#define OLT_HO_SIGNAL_SEC_SLOT_SHIFT 16u
#define OLT_HO_SIGNAL_SEC_SLOT_MASK 0x001F0000u
#define OLT_HO_UPD 0x538u
#define OLT_HO_CARR_RATE 0x53Cu
#define OLT_HO_CARR_STEP 0x540u
#define OLT_HO_CODE_RATE 0x544u
#define OLT_HO_CODE_STEP 0x548u
#define OLT_HO_LOOP_CFG(n) (0x54Cu + 4u * (uint32_t)(n))
#define OLT_ACQ_STATUS 0x570u
#define OLT_ACQ_STATUS_BUSY (1u << 0)
#define OLT_ACQ_STATUS_DONE (1u << 1)
#define OLT_ACQ_STATUS_ERROR (1u << 2)
#define OLT_ACQ_STATUS_REFUSED (1u << 3)
#define OLT_ACQ_STATUS_DETECT (1u << 4)
#define OLT_ACQ_STATUS_HO_DONE (1u << 5)
#define OLT_ACQ_STATUS_HO_OK (1u << 6)
#define OLT_ACQ_STATUS_RUN (1u << 7)
#define OLT_ACQ_STATUS_HO_CHANNEL_SHIFT 8u
#define OLT_ACQ_STATUS_HO_CHANNEL_MASK 0x00007F00u
#define OLT_ACQ_STATUS_RESTART (1u << 15)
#define OLT_NOISE_FLOOR 0x574u
#define OLT_CAPTURE_COUNT_LO 0x578u
#define OLT_CAPTURE_COUNT_HI 0x57Cu
#define OLT_CAPTURE_FRAC 0x580u
#define OLT_SEARCH_CYCLES 0x584u
#define OLT_NUM_PEAKS 4u
#define OLT_PEAK_POS(k) (0x590u + 0x10u * (uint32_t)(k))
#define OLT_PEAK_POS_P_SHIFT 0u
#define OLT_PEAK_POS_P_MASK 0x00007FFFu
#define OLT_PEAK_POS_B_SHIFT 16u
#define OLT_PEAK_POS_B_MASK 0x007F0000u
#define OLT_PEAK_FREQ(k) (0x594u + 0x10u * (uint32_t)(k))
#define OLT_PEAK_MAG(k) (0x598u + 0x10u * (uint32_t)(k))
#define OLT_PEAK_MAG_MASK 0x01FFFFFFu

/* Channel control, channel c in word c / 32, bit c % 32 */
#define OLT_CH_ACTIVE(word) (0x600u + 4u * (uint32_t)(word))
#define OLT_CH_POOL(word) (0x610u + 4u * (uint32_t)(word))
#define OLT_CH_LATE(word) (0x620u + 4u * (uint32_t)(word))
#define OLT_LATENCY_MAX 0x630u
#define OLT_CH_REFUSED(word) (0x640u + 4u * (uint32_t)(word))

/* Loop engine */
#define OLT_LOOP_DROP_COUNT 0x700u

/* Channel descriptors */
#define OLT_DESC(channel) (OLT_DESC_BASE + OLT_DESC_STRIDE * (uint32_t)(channel))
#define OLT_CH_CTRL 0x00u
#define OLT_CH_CTRL_GO (1u << 0)
#define OLT_CH_CTRL_ARM (1u << 1)
#define OLT_CH_CTRL_STATE_SHIFT 4u
#define OLT_CH_CTRL_STATE_MASK 0x00000030u
#define OLT_CH_STATE_IDLE 0u
#define OLT_CH_STATE_WAIT 1u
#define OLT_CH_STATE_ACTIVE 2u
#define OLT_SIGNAL 0x04u
#define OLT_SIGNAL_BAND (1u << 0)
#define OLT_SIGNAL_CODE_SRC (1u << 1)
#define OLT_SIGNAL_BOC (1u << 2)
#define OLT_SIGNAL_DISC (1u << 3)
#define OLT_SIGNAL_START_AT_COUNT (1u << 4)
#define OLT_SIGNAL_MEM_SLOT_SHIFT 8u
#define OLT_SIGNAL_MEM_SLOT_MASK 0x00003F00u
#define OLT_SIGNAL_SEC_SLOT_SHIFT 16u
#define OLT_SIGNAL_SEC_SLOT_MASK 0x001F0000u
#define OLT_CODE_LEN 0x08u
#define OLT_CODE_LEN_L_SHIFT 0u
#define OLT_CODE_LEN_L_MASK 0x00003FFFu
#define OLT_CODE_LEN_SEC_LEN_SHIFT 16u
#define OLT_CODE_LEN_SEC_LEN_MASK 0x07FF0000u
#define OLT_LFSR1_TAPS 0x0Cu
#define OLT_LFSR1_INIT 0x10u
#define OLT_LFSR1_STATE 0x14u
#define OLT_LFSR2_TAPS 0x18u
#define OLT_LFSR2_INIT 0x1Cu
#define OLT_LFSR2_STATE 0x20u
#define OLT_LFSR_TAPS_TAPS_SHIFT 0u
#define OLT_LFSR_TAPS_TAPS_MASK 0x00003FFFu
#define OLT_LFSR_TAPS_STAGES_SHIFT 16u
#define OLT_LFSR_TAPS_STAGES_MASK 0x000F0000u
#define OLT_LFSR_INIT_INIT_SHIFT 0u
#define OLT_LFSR_INIT_INIT_MASK 0x00003FFFu
#define OLT_LFSR_INIT_RESET_CHIP_SHIFT 16u
#define OLT_LFSR_INIT_RESET_CHIP_MASK 0x3FFF0000u
#define OLT_LFSR_STATE_MASK 0x00003FFFu
#define OLT_START_CHIP 0x24u
#define OLT_START_CHIP_CHIP_SHIFT 0u
#define OLT_START_CHIP_CHIP_MASK 0x00003FFFu
#define OLT_START_CHIP_EPOCH_SHIFT 16u
#define OLT_START_CHIP_EPOCH_MASK 0x001F0000u
#define OLT_START_SEC 0x28u
#define OLT_START_SEC_MASK 0x000003FFu
#define OLT_START_FRAC 0x2Cu
#define OLT_START_PHASE 0x30u
#define OLT_START_COUNT_LO 0x34u
#define OLT_START_COUNT_HI 0x38u
#define OLT_CARR_RATE 0x40u
#define OLT_CODE_RATE 0x44u
#define OLT_UPD_CTRL 0x48u
#define OLT_UPD_CTRL_LOAD_CARR (1u << 0)
#define OLT_UPD_CTRL_LOAD_CODE (1u << 1)
#define OLT_UPD_CTRL_INT_LEN_SHIFT 8u
#define OLT_UPD_CTRL_INT_LEN_MASK 0x00001F00u
#define OLT_UPD_CTRL_SPACING_SHIFT 16u
#define OLT_UPD_CTRL_SPACING_MASK 0x003F0000u
#define OLT_UPD_CTRL_CARR_MODE (1u << 24)
#define OLT_UPD_CTRL_CODE_MODE (1u << 25)
#define OLT_UPD_CTRL_CODE_MS_SHIFT 27u
#define OLT_UPD_CTRL_CODE_MS_MASK 0xF8000000u
#define OLT_LOOP_CFG(n) (0x4Cu + 4u * (uint32_t)(n))
#define OLT_LOOP_CFG_LO_SHIFT 0u
#define OLT_LOOP_CFG_LO_MASK 0x0000FFFFu
#define OLT_LOOP_CFG_HI_SHIFT 16u
#define OLT_LOOP_CFG_HI_MASK 0xFFFF0000u
#define OLT_LOOP_CFG5_CN0_OFF_SHIFT 0u
#define OLT_LOOP_CFG5_CN0_OFF_MASK 0x0000FFFFu
#define OLT_LOOP_CFG5_CN0_WINDOW_SHIFT 16u
#define OLT_LOOP_CFG5_CN0_WINDOW_MASK 0x00FF0000u
#define OLT_LOOP_CFG5_LOCK_COUNT_SHIFT 24u
#define OLT_LOOP_CFG5_LOCK_COUNT_MASK 0xFF000000u
#define OLT_LOOP_CFG6_FLI_THRESH_SHIFT 0u
#define OLT_LOOP_CFG6_FLI_THRESH_MASK 0x0000FFFFu
#define OLT_INT_LEN_MAX 20u
#define OLT_INT_TIME_MAX_MS 20u
#define OLT_SPACING_MAX 40u

/* Code SRAM window */
#define OLT_CODE_WORDS 16384u
#define OLT_CODE_WORD(word) (OLT_CODE_RAM_BASE + 4u * (uint32_t)(word))
#define OLT_PRIMARY_SLOT_WORDS 320u
#define OLT_NUM_PRIMARY_SLOTS 48u
#define OLT_SECONDARY_BASE 15360u
#define OLT_SECONDARY_SLOT_WORDS 32u
#define OLT_NUM_SECONDARY_SLOTS 32u

/* Dump record, 64 bytes */
typedef struct {
  uint64_t count;
  uint64_t info;
  uint64_t corr[4];
  int16_t phase_disc;
  int16_t freq_disc;
  int16_t code_disc;
  uint16_t reserved6;
  int32_t carr_rate;
  uint32_t code_rate;
} olt_dump_rec_t;

/* Dump record word 1 */
#define OLT_DUMP_CHANNEL_SHIFT 0u
#define OLT_DUMP_CHANNEL_MASK 0x7Full
#define OLT_DUMP_SATURATED (1ull << 7)
#define OLT_DUMP_PHASE_LOCK (1ull << 8)
#define OLT_DUMP_FREQ_LOCK (1ull << 9)
#define OLT_DUMP_CODE_LOCK (1ull << 10)
#define OLT_DUMP_ZERO_POWER (1ull << 11)
#define OLT_DUMP_CARR_GEN_SHIFT 12u
#define OLT_DUMP_CARR_GEN_MASK 0xF000ull
#define OLT_DUMP_CODE_GEN_SHIFT 16u
#define OLT_DUMP_CODE_GEN_MASK 0xF0000ull
#define OLT_DUMP_INT_LEN_SHIFT 20u
#define OLT_DUMP_INT_LEN_MASK 0x1F00000ull
#define OLT_DUMP_CARR_MODE (1ull << 25)
#define OLT_DUMP_CODE_MODE (1ull << 26)
#define OLT_DUMP_FIRST (1ull << 27)
#define OLT_DUMP_CN0_SHIFT 32u
#define OLT_DUMP_CN0_MASK 0xFFFF00000000ull

/* Correlation k (0 very early I, 1 very early Q, ... 9 very late Q), sign-extended */
static inline int32_t olt_dump_corr(const olt_dump_rec_t *rec, unsigned k) {
  unsigned bit = 24u * k;
  unsigned word = bit / 64u;
  unsigned shift = bit % 64u;
  uint64_t raw = rec->corr[word] >> shift;
  if (shift > 40u && word + 1u < 4u) raw |= rec->corr[word + 1u] << (64u - shift);
  raw &= 0xFFFFFFull;
  return (int32_t)(raw ^ 0x800000ull) - 0x800000;
}

/* Measurement record header, 64 bytes */
typedef struct {
  uint64_t count;
  uint32_t seq_number;
  uint32_t dropped;
  uint64_t valid_lo;
  uint32_t valid_hi;
  uint32_t reserved3;
  uint64_t reserved4[4];
} olt_meas_hdr_t;

/* Measurement entry, 32 bytes */
typedef struct {
  uint32_t code_frac;
  uint32_t chip_epoch;
  uint32_t carr_phase;
  int32_t carr_cycles;
  uint64_t status;
  int32_t carr_rate;
  uint32_t code_rate;
} olt_meas_entry_t;

/* Measurement entry word 0, upper half (chip_epoch) */
#define OLT_MEAS_CHIP_SHIFT 0u
#define OLT_MEAS_CHIP_MASK 0x00003FFFu
#define OLT_MEAS_EPOCH_SHIFT 16u
#define OLT_MEAS_EPOCH_MASK 0x001F0000u

/* Measurement entry word 2 (status) */
#define OLT_MEAS_SEC_INDEX_SHIFT 0u
#define OLT_MEAS_SEC_INDEX_MASK 0x3FFull
#define OLT_MEAS_CHANNEL_SHIFT 16u
#define OLT_MEAS_CHANNEL_MASK 0x7F0000ull
#define OLT_MEAS_VALID (1ull << 23)
#define OLT_MEAS_PHASE_LOCK (1ull << 24)
#define OLT_MEAS_FREQ_LOCK (1ull << 25)
#define OLT_MEAS_CODE_LOCK (1ull << 26)
#define OLT_MEAS_CN0_SHIFT 32u
#define OLT_MEAS_CN0_MASK 0xFFFF00000000ull
#define OLT_MEAS_CARR_GEN_SHIFT 48u
#define OLT_MEAS_CARR_GEN_MASK 0xF000000000000ull
#define OLT_MEAS_CODE_GEN_SHIFT 52u
#define OLT_MEAS_CODE_GEN_MASK 0xF0000000000000ull

/* Measurement record, 3,136 bytes */
typedef struct {
  olt_meas_hdr_t hdr;
  olt_meas_entry_t entry[OLT_NUM_CHANNELS];
} olt_meas_rec_t;

#define OLT_DUMP_RECORD_BYTES 64u
#define OLT_MEAS_RECORD_BYTES 3136u

/* Record size checks, usable from C and C++ */
#ifdef __cplusplus
#define OLT_STATIC_ASSERT(cond, msg) static_assert(cond, msg)
#else
#define OLT_STATIC_ASSERT(cond, msg) _Static_assert(cond, msg)
#endif

OLT_STATIC_ASSERT(sizeof(olt_dump_rec_t) == OLT_DUMP_RECORD_BYTES, "dump record size");
OLT_STATIC_ASSERT(sizeof(olt_meas_hdr_t) == 64u, "measurement header size");
OLT_STATIC_ASSERT(sizeof(olt_meas_entry_t) == 32u, "measurement entry size");
OLT_STATIC_ASSERT(sizeof(olt_meas_rec_t) == OLT_MEAS_RECORD_BYTES, "measurement record size");

#endif

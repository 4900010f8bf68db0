#ifndef CSH_GNSS_REGS_H
#define CSH_GNSS_REGS_H

#include <stdint.h>

/* byte offsets from the block's base address; every register is 32 bits wide */

#define CSH_FIELD(shift, width) (((width) >= 32 ? 0xFFFFFFFFu : ((1u << (width)) - 1u)) << (shift))

/* unit windows */
#define CSH_WIN_GLOBAL           0x00000u
#define CSH_WIN_TIMEBASE         0x01000u
#define CSH_WIN_BAND(b)          (0x02000u + 0x100u * (b))
#define CSH_WIN_RING             0x04000u
#define CSH_WIN_DUMP             0x05000u
#define CSH_WIN_LOCK             0x06000u
#define CSH_WIN_ACQ              0x07000u
#define CSH_WIN_CHAN             0x08000u
#define CSH_WIN_SHADOW(c)        (0x10000u + 0x100u * (c))
#define CSH_WIN_LOOP(c)          (0x20000u + 0x200u * (c))
#define CSH_WIN_LOOP_GLOBAL      0x2F000u
#define CSH_WIN_CODE_RAM(c)      (0x40000u + 0x400u * (c))

/* global registers and interrupt controller */
#define CSH_ID                   (CSH_WIN_GLOBAL + 0x000u)
#define CSH_VERSION              (CSH_WIN_GLOBAL + 0x004u)
#define CSH_BUILD                (CSH_WIN_GLOBAL + 0x008u)
#define CSH_SCRATCH              (CSH_WIN_GLOBAL + 0x00Cu)
#define CSH_IRQ_PENDING          (CSH_WIN_GLOBAL + 0x010u)
#define CSH_IRQ_ENABLE           (CSH_WIN_GLOBAL + 0x014u)
#define CSH_IRQ_STATUS           (CSH_WIN_GLOBAL + 0x018u)
#define CSH_IRQ_SET              (CSH_WIN_GLOBAL + 0x01Cu)
#define CSH_IRQ_OUT              (CSH_WIN_GLOBAL + 0x020u)
#define CSH_REG_TIMEOUTS         (CSH_WIN_GLOBAL + 0x024u)

#define CSH_ID_VALUE             0x43534847u
#define CSH_BUILD_BANDS          CSH_FIELD(0, 4)
#define CSH_BUILD_LANES          CSH_FIELD(4, 4)
#define CSH_BUILD_CHANNELS       CSH_FIELD(8, 8)
#define CSH_BUILD_FFT            CSH_FIELD(16, 4)
#define CSH_BUILD_MAC_LANES      CSH_FIELD(20, 12)

/* interrupt sources, bit positions in the IRQ registers */
#define CSH_IRQ_MEAS_WRITTEN     (1u << 0)
#define CSH_IRQ_MEAS_SKIPPED     (1u << 1)
#define CSH_IRQ_PROMPT_WRITTEN   (1u << 2)
#define CSH_IRQ_PROMPT_DROPPED   (1u << 3)
#define CSH_IRQ_ACQ_DONE         (1u << 4)
#define CSH_IRQ_RING_ERROR       (1u << 5)
#define CSH_IRQ_BAND_FAULT       (1u << 6)
#define CSH_IRQ_LOOP_LATE        (1u << 7)
#define CSH_IRQ_DUMP_OVERFLOW    (1u << 8)
#define CSH_IRQ_COMMIT_ERROR     (1u << 9)
#define CSH_IRQ_PPS              (1u << 10)
#define CSH_IRQ_EVENT_MARK       (1u << 11)
#define CSH_IRQ_LOCK_CHANGE      (1u << 12)
#define CSH_IRQ_EVENT_OVERFLOW   (1u << 13)
#define CSH_IRQ_ACQ_HANDOFF      (1u << 14)
#define CSH_IRQ_AGC_LOCKOUT      (1u << 15)

/* interrupt groups, bit positions in IRQ_OUT and irq_o */
#define CSH_IRQ_GROUP_RECORDS    0
#define CSH_IRQ_GROUP_DUMPS      1
#define CSH_IRQ_GROUP_ACQ        2
#define CSH_IRQ_GROUP_ERRORS     3
#define CSH_IRQ_GROUP_EVENTS     4

/* time base */
#define CSH_TB_INDEX_LO          (CSH_WIN_TIMEBASE + 0x000u)
#define CSH_TB_INDEX_HI          (CSH_WIN_TIMEBASE + 0x004u)
#define CSH_TB_CTRL              (CSH_WIN_TIMEBASE + 0x008u)
#define CSH_TB_PRESET_LO         (CSH_WIN_TIMEBASE + 0x00Cu)
#define CSH_TB_PRESET_HI         (CSH_WIN_TIMEBASE + 0x010u)
#define CSH_TB_EPOCH_FIRST_LO    (CSH_WIN_TIMEBASE + 0x014u)
#define CSH_TB_EPOCH_FIRST_HI    (CSH_WIN_TIMEBASE + 0x018u)
#define CSH_TB_EPOCH_PERIOD      (CSH_WIN_TIMEBASE + 0x01Cu)
#define CSH_TB_EPOCH_COUNT       (CSH_WIN_TIMEBASE + 0x020u)
#define CSH_TB_PPS_FIRST_LO      (CSH_WIN_TIMEBASE + 0x024u)
#define CSH_TB_PPS_FIRST_HI      (CSH_WIN_TIMEBASE + 0x028u)
#define CSH_TB_PPS_SLOT          (CSH_WIN_TIMEBASE + 0x02Cu)
#define CSH_TB_PPS_PERIOD        (CSH_WIN_TIMEBASE + 0x030u)
#define CSH_TB_PPS_WIDTH         (CSH_WIN_TIMEBASE + 0x034u)
#define CSH_TB_EVENT_STATUS      (CSH_WIN_TIMEBASE + 0x038u)
#define CSH_TB_EVENT_LO          (CSH_WIN_TIMEBASE + 0x03Cu)
#define CSH_TB_EVENT_HI          (CSH_WIN_TIMEBASE + 0x040u)

#define CSH_TB_CTRL_EPOCH_EN     (1u << 0)
#define CSH_TB_CTRL_PPS_EN       (1u << 1)
#define CSH_TB_CTRL_PRESET       (1u << 2)
#define CSH_TB_EVENT_COUNT       CSH_FIELD(0, 4)
#define CSH_TB_EVENT_OVERFLOW    (1u << 8)
#define CSH_TB_EVENT_HI_INDEX    CSH_FIELD(0, 16)
#define CSH_TB_EVENT_HI_SLOT     CSH_FIELD(16, 4)
#define CSH_TB_EVENT_HI_VALID    (1u << 31)

/* band interface of band b (0 A, 1 B, 2 C) */
#define CSH_BAND_STATUS(b)       (CSH_WIN_BAND(b) + 0x00u)
#define CSH_BAND_FAULT_COUNT(b)  (CSH_WIN_BAND(b) + 0x04u)
#define CSH_BAND_FAULT_CAUSE(b)  (CSH_WIN_BAND(b) + 0x08u)
#define CSH_BAND_DROP_COUNT(b)   (CSH_WIN_BAND(b) + 0x0Cu)
#define CSH_BAND_AGC(b)          (CSH_WIN_BAND(b) + 0x10u)
#define CSH_BAND_REQUANT(b)      (CSH_WIN_BAND(b) + 0x14u)
#define CSH_BAND_STAT_WINDOW(b)  (CSH_WIN_BAND(b) + 0x18u)
#define CSH_BAND_STAT_SEQ(b)     (CSH_WIN_BAND(b) + 0x1Cu)
#define CSH_BAND_STAT_MAG(b)     (CSH_WIN_BAND(b) + 0x20u)
#define CSH_BAND_STAT_POW(b)     (CSH_WIN_BAND(b) + 0x24u)
#define CSH_BAND_STAT_FULL(b)    (CSH_WIN_BAND(b) + 0x28u)
#define CSH_BAND_START_LO(b)     (CSH_WIN_BAND(b) + 0x2Cu)
#define CSH_BAND_START_HI(b)     (CSH_WIN_BAND(b) + 0x30u)
#define CSH_BAND_SLIP(b)         (CSH_WIN_BAND(b) + 0x34u)
#define CSH_BAND_RECENTRE(b)     (CSH_WIN_BAND(b) + 0x38u)
#define CSH_BAND_AGC_CTRL(b)     (CSH_WIN_BAND(b) + 0x3Cu)
#define CSH_BAND_AGC_TARGET(b)   (CSH_WIN_BAND(b) + 0x40u)
#define CSH_BAND_LOCKOUT(b)      (CSH_WIN_BAND(b) + 0x44u)
#define CSH_BAND_LOCKOUTS(b)     (CSH_WIN_BAND(b) + 0x48u)
#define CSH_BAND_AGC_ACC(b)      (CSH_WIN_BAND(b) + 0x4Cu)

#define CSH_BAND_STATUS_RUNNING  (1u << 0)
#define CSH_BAND_STATUS_IN_RESET (1u << 1)
#define CSH_BAND_STATUS_LEVEL    CSH_FIELD(8, 5)
#define CSH_BAND_STATUS_BAND     CSH_FIELD(30, 2)
#define CSH_BAND_REQUANT_T1      CSH_FIELD(0, 8)
#define CSH_BAND_REQUANT_T2      CSH_FIELD(8, 8)
#define CSH_BAND_REQUANT_T3      CSH_FIELD(16, 8)
#define CSH_BAND_SLIP_SAMPLES    CSH_FIELD(0, 16)
#define CSH_BAND_SLIP_SATURATED  (1u << 16)
#define CSH_BAND_SLIP_RECENTRES  CSH_FIELD(24, 8)
#define CSH_BAND_RECENTRE_LIMIT  CSH_FIELD(0, 8)
#define CSH_BAND_AGC_WORD        CSH_FIELD(0, 6)
#define CSH_BAND_AGC_CTRL_LOOP   (1u << 0)
#define CSH_BAND_AGC_CTRL_WINDOW CSH_FIELD(8, 4)
#define CSH_BAND_AGC_CTRL_GAIN   CSH_FIELD(16, 8)
#define CSH_BAND_AGC_TARGET_MAG  CSH_FIELD(0, 9)
#define CSH_BAND_LOCKOUT_LIMIT   CSH_FIELD(0, 16)
#define CSH_BAND_AGC_ACC_VALUE   CSH_FIELD(0, 18)

/* mitigation of band b (1 B, 2 C), window 0x03000 + 0x800 * (b - 1) */
#define CSH_WIN_MIT(b)           (0x03000u + 0x800u * ((b) - 1u))
#define CSH_MIT_STATUS(b)        (CSH_WIN_MIT(b) + 0x00u)
#define CSH_MIT_SWAP(b)          (CSH_WIN_MIT(b) + 0x04u)
#define CSH_MIT_SWAP_LO(b)       (CSH_WIN_MIT(b) + 0x08u)
#define CSH_MIT_SWAP_HI(b)       (CSH_WIN_MIT(b) + 0x0Cu)
#define CSH_MIT_DETECT(b)        (CSH_WIN_MIT(b) + 0x10u)
#define CSH_MIT_GUARD(b)         (CSH_WIN_MIT(b) + 0x14u)
#define CSH_MIT_FLOOR(b)         (CSH_WIN_MIT(b) + 0x18u)
#define CSH_MIT_PULSES(b)        (CSH_WIN_MIT(b) + 0x1Cu)
#define CSH_MIT_BLANKED(b)       (CSH_WIN_MIT(b) + 0x20u)
#define CSH_MIT_SWAPS(b)         (CSH_WIN_MIT(b) + 0x24u)
#define CSH_MIT_K_LIVE(b, j)     (CSH_WIN_MIT(b) + 0x30u + 4u * (j))
#define CSH_MIT_BANK_CTRL(b)     (CSH_WIN_MIT(b) + 0x40u)
#define CSH_MIT_BANK_K(b, j)     (CSH_WIN_MIT(b) + 0x44u + 8u * (j))
#define CSH_MIT_BANK_G(b, j)     (CSH_WIN_MIT(b) + 0x48u + 8u * (j))
#define CSH_MIT_ACTIVE_CTRL(b)   (CSH_WIN_MIT(b) + 0x80u)
#define CSH_MIT_ACTIVE_K(b, j)   (CSH_WIN_MIT(b) + 0x84u + 8u * (j))
#define CSH_MIT_ACTIVE_G(b, j)   (CSH_WIN_MIT(b) + 0x88u + 8u * (j))

#define CSH_MIT_STATUS_ACTIVE    (1u << 0)
#define CSH_MIT_STATUS_ARMED     (1u << 1)
#define CSH_MIT_STATUS_LATE      (1u << 2)
#define CSH_MIT_STATUS_MODE      CSH_FIELD(4, 2)
#define CSH_MIT_SWAP_ARM         (1u << 0)
#define CSH_MIT_DETECT_MULT      CSH_FIELD(0, 8)
#define CSH_MIT_DETECT_FULL      CSH_FIELD(8, 8)
#define CSH_MIT_DETECT_SHIFT     CSH_FIELD(16, 4)
#define CSH_MIT_GUARD_PRE        CSH_FIELD(0, 5)
#define CSH_MIT_GUARD_POST       CSH_FIELD(8, 8)
#define CSH_MIT_BANK_MODE        CSH_FIELD(0, 2)
#define CSH_MIT_BANK_STEP        CSH_FIELD(4, 4)
#define CSH_MIT_BANK_EN          CSH_FIELD(8, 4)
#define CSH_MIT_BANK_ADAPT       CSH_FIELD(12, 4)
#define CSH_MIT_BANK_LOAD        CSH_FIELD(16, 4)
#define CSH_MIT_MODE_BYPASS      0u
#define CSH_MIT_MODE_BLANK       1u
#define CSH_MIT_MODE_NOTCH       2u
#define CSH_MIT_MODE_HYBRID      3u

/* ring DMA, ring r: 0 measurement, 1 prompt, 2 acquisition */
#define CSH_RING_MEAS            0
#define CSH_RING_PROMPT          1
#define CSH_RING_ACQ             2
#define CSH_RING_BASE_LO(r)      (CSH_WIN_RING + 0x40u * (r) + 0x00u)
#define CSH_RING_BASE_HI(r)      (CSH_WIN_RING + 0x40u * (r) + 0x04u)
#define CSH_RING_SIZE(r)         (CSH_WIN_RING + 0x40u * (r) + 0x08u)
#define CSH_RING_WR(r)           (CSH_WIN_RING + 0x40u * (r) + 0x0Cu)
#define CSH_RING_RD(r)           (CSH_WIN_RING + 0x40u * (r) + 0x10u)
#define CSH_RING_CTRL(r)         (CSH_WIN_RING + 0x40u * (r) + 0x14u)
#define CSH_RING_STATUS(r)       (CSH_WIN_RING + 0x40u * (r) + 0x18u)
#define CSH_RING_DROPS(r)        (CSH_WIN_RING + 0x40u * (r) + 0x1Cu)
#define CSH_RING_MEAS_SKIPS      (CSH_WIN_RING + 0x0C0u)

#define CSH_RING_CTRL_ENABLE     (1u << 0)
#define CSH_RING_CTRL_ERR_CLEAR  (1u << 1)
#define CSH_RING_STATUS_STOPPED  (1u << 0)
#define CSH_RING_STATUS_RESP     CSH_FIELD(1, 2)
#define CSH_RING_STATUS_CLEAR_PENDING (1u << 3)
#define CSH_RING_STATUS_BUSY     (1u << 4)

/* dump manager */
#define CSH_DUMP_CTRL            (CSH_WIN_DUMP + 0x000u)
#define CSH_DUMP_STATUS          (CSH_WIN_DUMP + 0x004u)
#define CSH_DUMPS_FORWARDED      (CSH_WIN_DUMP + 0x008u)
#define CSH_PROMPT_DROPS         (CSH_WIN_DUMP + 0x00Cu)
#define CSH_INTCTL_POSTS         (CSH_WIN_DUMP + 0x010u)
#define CSH_INTCTL_DEFERRED      (CSH_WIN_DUMP + 0x014u)
#define CSH_PROMPT_MASK(k)       (CSH_WIN_DUMP + 0x020u + 4u * (k))
#define CSH_INTCFG(c)            (CSH_WIN_DUMP + 0x100u + 4u * (c))

#define CSH_DUMP_CTRL_PROMPT_EN  (1u << 0)
#define CSH_DUMP_CTRL_CLEAR_STATS (1u << 31)
#define CSH_INTCFG_PERIODS       CSH_FIELD(0, 5)
#define CSH_INTCFG_PHASE         CSH_FIELD(8, 5)
#define CSH_INTCFG_ENABLE        (1u << 16)
#define CSH_SYNC_GAINED          (CSH_WIN_DUMP + 0x018u)
#define CSH_SYNC_LOST            (CSH_WIN_DUMP + 0x01Cu)
#define CSH_SYNCCFG(c)           (CSH_WIN_DUMP + 0x300u + 4u * (c))
#define CSH_SYNC_STATUS(c)       (CSH_WIN_DUMP + 0x500u + 4u * (c))
#define CSH_SECCODE(c, w)        (CSH_WIN_DUMP + 0x800u + 16u * (c) + 4u * (w))
#define CSH_SYNCCFG_MODE         CSH_FIELD(0, 2)
#define CSH_SYNCCFG_MODE_OFF     0u
#define CSH_SYNCCFG_MODE_SEC     1u
#define CSH_SYNCCFG_MODE_BIT     2u
#define CSH_SYNCCFG_DATA         (1u << 2)
#define CSH_SYNCCFG_CONFIRM      CSH_FIELD(4, 4)
#define CSH_SYNCCFG_LEN_M1       CSH_FIELD(8, 7)
#define CSH_SYNCCFG_LOSS         CSH_FIELD(16, 4)
#define CSH_SYNCCFG_BITS         CSH_FIELD(20, 6)
#define CSH_SYNCCFG_THRESH       CSH_FIELD(26, 6)
#define CSH_SYNC_STATUS_SYNCED   (1u << 0)
#define CSH_SYNC_STATUS_POL      (1u << 1)

/* lock and C/N0 */
#define CSH_LOCK_CTRL            (CSH_WIN_LOCK + 0x000u)
#define CSH_CN0_THRESH           (CSH_WIN_LOCK + 0x004u)
#define CSH_CARR_THRESH          (CSH_WIN_LOCK + 0x008u)
#define CSH_FREQ_THRESH          (CSH_WIN_LOCK + 0x00Cu)
#define CSH_LOCK_UPDATES         (CSH_WIN_LOCK + 0x010u)
#define CSH_LOCK_SKIPPED         (CSH_WIN_LOCK + 0x014u)
#define CSH_LOCK_LOST            (CSH_WIN_LOCK + 0x018u)
#define CSH_LOCK_STATUS(c)       (CSH_WIN_LOCK + 0x100u + 4u * (c))

#define CSH_LOCK_CTRL_WINDOW_LOG2 CSH_FIELD(0, 3)
#define CSH_LOCK_CTRL_LOCK_COUNT CSH_FIELD(8, 3)
#define CSH_LOCK_CTRL_CLEAR_STATS (1u << 31)
#define CSH_LOCK_STATUS_CN0      CSH_FIELD(0, 16)
#define CSH_LOCK_STATUS_FLAGS    CSH_FIELD(16, 4)

/* lock flags, as in LOCK_STATUS bits 19:16 shifted down and measurement entries */
#define CSH_LOCK_CARR            (1u << 0)
#define CSH_LOCK_FREQ            (1u << 1)
#define CSH_LOCK_CODE            (1u << 2)
#define CSH_LOCK_SYNC            (1u << 3)

/* acquisition */
#define CSH_ACQ_CMD              (CSH_WIN_ACQ + 0x000u)
#define CSH_ACQ_STATUS           (CSH_WIN_ACQ + 0x004u)
#define CSH_ACQ_CODE             (CSH_WIN_ACQ + 0x008u)
#define CSH_ACQ_SEARCH           (CSH_WIN_ACQ + 0x00Cu)
#define CSH_ACQ_WINDOW           (CSH_WIN_ACQ + 0x010u)
#define CSH_ACQ_DRIFT            (CSH_WIN_ACQ + 0x014u)
#define CSH_ACQ_CENTRE           (CSH_WIN_ACQ + 0x018u)
#define CSH_ACQ_THRESHOLD        (CSH_WIN_ACQ + 0x01Cu)
#define CSH_ACQ_START_LO         (CSH_WIN_ACQ + 0x020u)
#define CSH_ACQ_START_HI         (CSH_WIN_ACQ + 0x024u)
#define CSH_ACQ_CODE_FREQ        (CSH_WIN_ACQ + 0x028u)
#define CSH_ACQ_AID              (CSH_WIN_ACQ + 0x02Cu)
#define CSH_ACQ_HANDOFF_CHAN     (CSH_WIN_ACQ + 0x030u)
#define CSH_ACQ_MARGIN           (CSH_WIN_ACQ + 0x034u)
#define CSH_ACQ_CAP_INDEX_LO     (CSH_WIN_ACQ + 0x040u)
#define CSH_ACQ_CAP_INDEX_HI     (CSH_WIN_ACQ + 0x044u)
#define CSH_ACQ_CAP_BLANKED      (CSH_WIN_ACQ + 0x048u)
#define CSH_ACQ_HO_INDEX_LO      (CSH_WIN_ACQ + 0x050u)
#define CSH_ACQ_HO_INDEX_HI      (CSH_WIN_ACQ + 0x054u)
#define CSH_ACQ_HO_CHIP          (CSH_WIN_ACQ + 0x058u)
#define CSH_ACQ_HO_FRAC          (CSH_WIN_ACQ + 0x05Cu)
#define CSH_ACQ_HO_CARR          (CSH_WIN_ACQ + 0x060u)
#define CSH_ACQ_HO_CODE          (CSH_WIN_ACQ + 0x064u)
#define CSH_ACQ_CODE_MEM(w)      (CSH_WIN_ACQ + 0x800u + 4u * (w))
#define CSH_ACQ_CODE_WORDS       320u

#define CSH_ACQ_CMD_START        (1u << 0)
#define CSH_ACQ_CMD_ABORT        (1u << 1)
#define CSH_ACQ_STATUS_STATE     CSH_FIELD(0, 3)
#define CSH_ACQ_STATUS_BUSY      (1u << 3)
#define CSH_ACQ_STATUS_DETECTED  (1u << 4)
#define CSH_ACQ_STATUS_INVALID   (1u << 5)
#define CSH_ACQ_STATUS_HANDOFF   CSH_FIELD(6, 3)
#define CSH_ACQ_STATUS_SEARCHES  CSH_FIELD(16, 16)
#define CSH_ACQ_CODE_LEN_M1      CSH_FIELD(0, 14)
#define CSH_ACQ_CODE_BOC         (1u << 16)
#define CSH_ACQ_SEARCH_NONCOH_M1 CSH_FIELD(0, 5)
#define CSH_ACQ_SEARCH_WINDOWED  (1u << 8)
#define CSH_ACQ_SEARCH_HANDOFF   (1u << 9)
#define CSH_ACQ_SEARCH_DRIFT     (1u << 10)
#define CSH_ACQ_SEARCH_NOW       (1u << 11)
#define CSH_ACQ_SEARCH_BAND      CSH_FIELD(16, 2)
#define CSH_ACQ_SEARCH_SHIFT     CSH_FIELD(24, 4)
#define CSH_ACQ_WINDOW_FIRST     CSH_FIELD(0, 16)
#define CSH_ACQ_WINDOW_COUNT_M1  CSH_FIELD(16, 16)

/* acquisition engine states, ACQ_STATUS bits 2:0 */
#define CSH_ACQ_IDLE             0u
#define CSH_ACQ_WAIT             1u
#define CSH_ACQ_CAPTURE          2u
#define CSH_ACQ_SEARCHING        3u
#define CSH_ACQ_DETECT           4u
#define CSH_ACQ_HANDOFF          5u
#define CSH_ACQ_RECORD           6u
#define CSH_ACQ_ABORT            7u

/* handoff results, ACQ_STATUS bits 8:6 and record word 2 bits 58:56 */
#define CSH_HO_NONE              0u
#define CSH_HO_STARTED           1u
#define CSH_HO_BUSY              2u
#define CSH_HO_REFUSED           3u
#define CSH_HO_LATE              4u

/* acquisition record fields: first bit in the record (64 * word + bit) and width */
#define CSH_ACQ_REC_INDEX_LSB    0u
#define CSH_ACQ_REC_INDEX_W      48u
#define CSH_ACQ_REC_FLAGS_LSB    48u
#define CSH_ACQ_REC_FLAGS_W      8u
#define CSH_ACQ_REC_PEAK_MAG_LSB 64u
#define CSH_ACQ_REC_PEAK_MAG_W   32u
#define CSH_ACQ_REC_PEAK_HYP_LSB 96u
#define CSH_ACQ_REC_PEAK_HYP_W   16u
#define CSH_ACQ_REC_PEAK_BIN_LSB 112u
#define CSH_ACQ_REC_PEAK_BIN_W   7u
#define CSH_ACQ_REC_HO_CHAN_LSB  121u
#define CSH_ACQ_REC_HO_CHAN_W    7u
#define CSH_ACQ_REC_SECOND_MAG_LSB 128u
#define CSH_ACQ_REC_SECOND_MAG_W 32u
#define CSH_ACQ_REC_CELL_COUNT_LSB 160u
#define CSH_ACQ_REC_CELL_COUNT_W 24u
#define CSH_ACQ_REC_HO_RESULT_LSB 184u
#define CSH_ACQ_REC_HO_RESULT_W  3u
#define CSH_ACQ_REC_NONCOH_M1_LSB 187u
#define CSH_ACQ_REC_NONCOH_M1_W  5u
#define CSH_ACQ_REC_CELL_SUM_LSB 192u
#define CSH_ACQ_REC_CELL_SUM_W   48u
#define CSH_ACQ_REC_SECOND_HYP_LSB 240u
#define CSH_ACQ_REC_SECOND_HYP_W 16u
#define CSH_ACQ_REC_SECOND_BIN_LSB 256u
#define CSH_ACQ_REC_SECOND_BIN_W 7u

/* acquisition record flags, bits of the flags field */
#define CSH_ACQ_FLAG_DETECTED    (1u << 0)
#define CSH_ACQ_FLAG_INVALID     (1u << 1)
#define CSH_ACQ_FLAG_LATE_START  (1u << 2)
#define CSH_ACQ_FLAG_BLANKED     (1u << 3)
#define CSH_ACQ_FLAG_WINDOWED    (1u << 4)
#define CSH_ACQ_FLAG_HANDOFF_EN  (1u << 5)
#define CSH_ACQ_FLAG_NARROW      (1u << 6)

/* channel manager */
#define CSH_COMMIT               (CSH_WIN_CHAN + 0x000u)
#define CSH_CHANNELS             (CSH_WIN_CHAN + 0x004u)
#define CSH_LATE_START           (CSH_WIN_CHAN + 0x010u)
#define CSH_DUMP_OVERFLOW        (CSH_WIN_CHAN + 0x014u)
#define CSH_DISCARDED            (CSH_WIN_CHAN + 0x018u)
#define CSH_LATE_UPDATE          (CSH_WIN_CHAN + 0x01Cu)
#define CSH_REFUSED              (CSH_WIN_CHAN + 0x020u)
#define CSH_CHAN_STATUS(c)       (CSH_WIN_CHAN + 0x400u + 4u * (c))
#define CSH_CODE_SLEW(c)         (CSH_WIN_CHAN + 0x800u + 8u * (c))
#define CSH_CARR_SLEW(c)         (CSH_WIN_CHAN + 0x804u + 8u * (c))

#define CSH_COMMIT_CHANNEL       CSH_FIELD(0, 7)
#define CSH_COMMIT_DISABLE_NOW   (1u << 8)
#define CSH_CHAN_STATUS_STATE    CSH_FIELD(0, 2)
#define CSH_CHAN_STATUS_GEN      CSH_FIELD(8, 8)
#define CSH_CHAN_STATUS_PENDING  (1u << 16)

#define CSH_STATE_IDLE           0u
#define CSH_STATE_ARMED          1u
#define CSH_STATE_PREROLL        2u
#define CSH_STATE_TRACKING       3u

/*
 * Shadow row of channel c: word k at CSH_WIN_SHADOW(c) + 4*k holds bits
 * [32k+31:32k] of the 592-bit configuration record. A field is given by the
 * position of its lowest bit in the record and its width, and may span two
 * words.
 */
#define CSH_SHADOW_WORDS         19u

typedef struct {
  uint16_t lsb;
  uint8_t  width;
} csh_shadow_field_t;

#define CSH_SF_START_FRAC        ((csh_shadow_field_t){0, 32})
#define CSH_SF_START_CHIP        ((csh_shadow_field_t){32, 14})
#define CSH_SF_START_INDEX       ((csh_shadow_field_t){46, 48})
#define CSH_SF_CODE_FREQ         ((csh_shadow_field_t){94, 32})
#define CSH_SF_CARR_FREQ         ((csh_shadow_field_t){126, 32})
#define CSH_SF_LOOP_RESET        ((csh_shadow_field_t){158, 1})
#define CSH_SF_LOAD_FREQ         ((csh_shadow_field_t){159, 1})
#define CSH_SF_DISABLE           ((csh_shadow_field_t){160, 1})
#define CSH_SF_BAND              ((csh_shadow_field_t){161, 2})
#define CSH_SF_TAP_OFF(k)        ((csh_shadow_field_t){(uint16_t)(163 + 10 * (k)), 10})
#define CSH_SF_BOC               ((csh_shadow_field_t){213, 1})
#define CSH_SF_SEC_CODE          ((csh_shadow_field_t){214, 128})
#define CSH_SF_SEC_LEN_M1        ((csh_shadow_field_t){342, 7})
#define CSH_SF_SEC_EN            ((csh_shadow_field_t){349, 1})
#define CSH_SF_SEG_CHIP          ((csh_shadow_field_t){350, 14})
#define CSH_SF_SEG_EN            ((csh_shadow_field_t){364, 1})
#define CSH_SF_CODE_LEN_M1       ((csh_shadow_field_t){365, 14})
/* register A is lfsr[0], register B is lfsr[1] */
#define CSH_SF_LFSR_INIT1(n)     ((csh_shadow_field_t){(uint16_t)(379 + 106 * (n)), 25})
#define CSH_SF_LFSR_INIT0(n)     ((csh_shadow_field_t){(uint16_t)(404 + 106 * (n)), 25})
#define CSH_SF_LFSR_OUT_MASK(n)  ((csh_shadow_field_t){(uint16_t)(429 + 106 * (n)), 25})
#define CSH_SF_LFSR_TAPS(n)      ((csh_shadow_field_t){(uint16_t)(454 + 106 * (n)), 25})
#define CSH_SF_LFSR_LEN_M1(n)    ((csh_shadow_field_t){(uint16_t)(479 + 106 * (n)), 5})
#define CSH_SF_LFSR_GALOIS(n)    ((csh_shadow_field_t){(uint16_t)(484 + 106 * (n)), 1})
#define CSH_SF_CODE_SRC          ((csh_shadow_field_t){591, 1})

#define CSH_CODE_SRC_LFSR        0u
#define CSH_CODE_SRC_MEMORY      1u

/*
 * Code RAM page of channel c: word k at CSH_CODE_RAM_WORD(c, k) holds chips
 * 32k to 32k+31 of a memory code, chip 32k+i in bit i, 1 standing for -1.
 * Only an idle channel's page can be written or read, with all four byte
 * strobes on a write; other accesses return SLVERR.
 */
#define CSH_CODE_RAM_CHIPS       8192u
#define CSH_CODE_RAM_WORDS       256u
#define CSH_CODE_RAM_WORD(c, k)  (CSH_WIN_CODE_RAM(c) + 4u * (k))

/* tap order in CSH_SF_TAP_OFF and in the dump sums */
#define CSH_TAP_VE               0
#define CSH_TAP_E                1
#define CSH_TAP_P                2
#define CSH_TAP_L                3
#define CSH_TAP_VL               4

/* loop engine, channel c */
#define CSH_LOOP_CTRL(c)         (CSH_WIN_LOOP(c) + 0x000u)
#define CSH_LOOP_AID(c)          (CSH_WIN_LOOP(c) + 0x004u)
#define CSH_LOOP_NOM(c)          (CSH_WIN_LOOP(c) + 0x008u)
#define CSH_LOOP_COEF(c, s, j)   (CSH_WIN_LOOP(c) + 0x100u + 0x20u * (s) + 4u * (j))

#define CSH_LOOP_CTRL_ENABLE     (1u << 0)
#define CSH_LOOP_CTRL_CARR_MODE  CSH_FIELD(1, 2)
#define CSH_LOOP_CTRL_CODE_EN    (1u << 3)
#define CSH_LOOP_CTRL_COSTAS     (1u << 4)
#define CSH_LOOP_CTRL_SET        CSH_FIELD(5, 2)
#define CSH_LOOP_CTRL_BUMP_COUNT CSH_FIELD(8, 8)
#define CSH_LOOP_CTRL_LONG_SET   CSH_FIELD(16, 2)
#define CSH_LOOP_CTRL_LONG_EN    (1u << 18)
#define CSH_LOOP_COEF_MANTISSA   CSH_FIELD(0, 16)
#define CSH_LOOP_COEF_SHIFT      CSH_FIELD(16, 5)

#define CSH_CARR_MODE_OPEN       0u
#define CSH_CARR_MODE_PLL        1u
#define CSH_CARR_MODE_FLL_PLL    2u
#define CSH_CARR_MODE_FLL        3u

#define CSH_COEF_K1              0
#define CSH_COEF_K2              1
#define CSH_COEF_K3              2
#define CSH_COEF_KF1             3
#define CSH_COEF_KF2             4
#define CSH_COEF_KC1             5
#define CSH_COEF_KC2             6

/* loop engine global */
#define CSH_LOOP_STATUS          (CSH_WIN_LOOP_GLOBAL + 0x000u)
#define CSH_LOOP_ERROR           (CSH_WIN_LOOP_GLOBAL + 0x004u)
#define CSH_LOOP_UPDATES         (CSH_WIN_LOOP_GLOBAL + 0x008u)
#define CSH_LOOP_SKIPPED         (CSH_WIN_LOOP_GLOBAL + 0x00Cu)
#define CSH_LOOP_LATE_COUNT      (CSH_WIN_LOOP_GLOBAL + 0x010u)
#define CSH_LOOP_JUMPS           (CSH_WIN_LOOP_GLOBAL + 0x014u)
#define CSH_LOOP_SLACK_MIN       (CSH_WIN_LOOP_GLOBAL + 0x018u)
#define CSH_LOOP_QUEUE_MAX       (CSH_WIN_LOOP_GLOBAL + 0x01Cu)

#define CSH_LOOP_ERROR_LATE      (1u << 0)

/* ring record types, byte 7 of word 0 */
#define CSH_REC_MEAS             0x01u
#define CSH_REC_PROMPT           0x02u
#define CSH_REC_ACQ              0x03u

#define CSH_MEAS_HEADER_WORDS    2u
#define CSH_MEAS_ENTRY_WORDS     5u
#define CSH_PROMPT_WORDS         4u
#define CSH_ACQ_WORDS            5u

#endif

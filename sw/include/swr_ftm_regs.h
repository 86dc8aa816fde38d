/* Scrubwren FTM register map */

#ifndef SWR_FTM_REGS_H
#define SWR_FTM_REGS_H

#include <stdint.h>

/* Identification, control and status */
#define SWR_ID                      0x0000u
#define SWR_VERSION                 0x0004u
#define SWR_BUILD                   0x0008u
#define SWR_CTRL                    0x000Cu
#define SWR_STATUS                  0x0010u
#define SWR_SPACE                   0x0014u
#define SWR_RESERVED                0x0018u
#define SWR_TIME_LO                 0x0020u
#define SWR_TIME_HI                 0x0024u
#define SWR_IRQ_STATUS              0x0030u
#define SWR_IRQ_ENABLE              0x0034u
#define SWR_COAL_COUNT              0x0040u
#define SWR_COAL_TIME               0x0044u
/* DROP_THRESH [31:0], drop counter value that raises IRQ_DROP, 0 off */
#define SWR_DROP_THRESH             0x0048u

#define SWR_ID_VALUE                0x53575246u
#define SWR_VERSION_VALUE           0x00010002u

#define SWR_BUILD_CHAINS(v)         ((v) & 0x7u)
#define SWR_BUILD_LOG2N(v)          (((v) >> 4) & 0xFu)
#define SWR_BUILD_SESSIONS(v)       (((v) >> 8) & 0x1FFu)
#define SWR_BUILD_INITIATOR         (1u << 20)
#define SWR_BUILD_AVERAGING         (1u << 21)
#define SWR_BUILD_RING              (1u << 22)

#define SWR_CTRL_INGEST_EN          (1u << 0)
#define SWR_CTRL_REFINE_EN          (1u << 1)
#define SWR_CTRL_XCHG_EN            (1u << 2)

#define SWR_STATUS_SWEEP            (1u << 0)
#define SWR_STATUS_WIN_BUSY         (1u << 1)

#define SWR_TIME_HI_TIME(v)         ((v) & 0xFFFFu)
#define SWR_TIME_HI_EPOCH(v)        (((v) >> 28) & 0xFu)

/* Interrupt causes, IRQ_STATUS (write one to clear) and IRQ_ENABLE */
#define SWR_IRQ_RECORDS             (1u << 0)
#define SWR_IRQ_RING_ERROR          (1u << 1)
#define SWR_IRQ_DROP                (1u << 2)
#define SWR_IRQ_STRAY               (1u << 3)
#define SWR_IRQ_SWEEP_DONE          (1u << 4)
#define SWR_IRQ_RING_IDLE           (1u << 5)
#define SWR_IRQ_INTEGRITY           (1u << 6)

/* Time base; TB_INCR_INT, TB_PHASE_TRIM and TB_LOAD_HI need full-word writes */
#define SWR_TB_INCR_FRAC            0x0100u
#define SWR_TB_INCR_INT             0x0104u
#define SWR_TB_RATE_TRIM            0x0108u
#define SWR_TB_PHASE_TRIM           0x010Cu
#define SWR_TB_LOAD_LO              0x0110u
#define SWR_TB_LOAD_HI              0x0114u

/* Calibration, signed ps, entry 4 x chain + bandwidth */
#define SWR_TX_CAL(chain, bw)       (0x0200u + 4u * (4u * (chain) + (bw)))
#define SWR_RX_CAL(chain, bw)       (0x0240u + 4u * (4u * (chain) + (bw)))

/* Ingest and tone maps */
#define SWR_INGEST_CTRL             0x0300u
#define SWR_MAP_CTRL(map)           (0x0380u + 8u * (map))
#define SWR_MAP_SIZE(map)           (0x0384u + 8u * (map))
#define SWR_MAP_CTRL_VALID          (1u << 0)
#define SWR_MAP_CTRL_LOG2N(n)       (((uint32_t)(n) & 0xFu) << 4)
#define SWR_MAP_CTRL_BASE(b)        (((uint32_t)(b) & 0x1FFFu) << 16)
#define SWR_MAP_SIZE_TONES(n)       ((uint32_t)(n) & 0xFFFu)
#define SWR_MAP_SIZE_TAPER(n)       (((uint32_t)(n) & 0x7FFu) << 16)

/* CIR, detector and refinement */
#define SWR_CIR_TAIL                0x0400u
#define SWR_DET_NOISE_K             0x0404u
#define SWR_DET_PEAK_F              0x0408u
#define SWR_DET_WINDOW              0x040Cu
#define SWR_DET_MIN_SNR             0x0410u
#define SWR_REFINE_CTRL             0x0420u
#define SWR_CIR_TAIL_VALUE(start, log2len) \
    (((uint32_t)(start) & 0x7FFu) | (((uint32_t)(log2len) & 0xFu) << 16))
#define SWR_DET_WINDOW_VALUE(window, precursor) \
    (((uint32_t)(window) & 0x7FFu) | (((uint32_t)(precursor) & 0x7FFu) << 16))
#define SWR_REFINE_CTRL_VALUE(fit_tol, path_thresh) \
    (((uint32_t)(fit_tol) & 0xFFu) | (((uint32_t)(path_thresh) & 0xFFFFu) << 16))

/* Ranging integrity; the RTT floor exists in AP-full only and reads 0 in AP-lite */
#define SWR_INTEG_CTRL              0x0440u
#define SWR_INTEG_LEAD              0x0444u
#define SWR_INTEG_SPREAD            0x0448u
#define SWR_INTEG_PREPATH           0x044Cu
#define SWR_INTEG_PREPATH_K         0x0450u
#define SWR_INTEG_RTT_FLOOR         0x0454u
#define SWR_INTEG_CTRL_LEAD_EN      (1u << 0)
#define SWR_INTEG_CTRL_SPREAD_EN    (1u << 1)
#define SWR_INTEG_CTRL_PREPATH_EN   (1u << 2)
#define SWR_INTEG_CTRL_RTT_FLOOR_EN (1u << 3)
#define SWR_INTEG_LEAD_VALUE(span)  ((uint32_t)(span) & 0x7FFu)
#define SWR_INTEG_SPREAD_VALUE(ps)  ((uint32_t)(ps) & 0xFFFFFu)
#define SWR_INTEG_PREPATH_VALUE(span, guard) \
    (((uint32_t)(span) & 0x7FFu) | (((uint32_t)(guard) & 0x7FFu) << 16))
#define SWR_INTEG_PREPATH_K_VALUE(k) ((uint32_t)(k) & 0xFFFFu)

/* Integrity causes, in the records' integrity fields */
#define SWR_INTEG_CAUSE_LEAD        (1u << 0)
#define SWR_INTEG_CAUSE_SPREAD      (1u << 1)
#define SWR_INTEG_CAUSE_PREPATH     (1u << 2)
#define SWR_INTEG_CAUSE_RTT_FLOOR   (1u << 3)

/* Exchanges and averaging */
#define SWR_XCHG_TICK               0x0480u
#define SWR_XCHG_TIMEOUT            0x0484u
#define SWR_XCHG_REPORT_TIMEOUT     0x0488u
#define SWR_AVG_TRIM                0x0490u
#define SWR_AVG_CARRIER_RECIP       0x0494u

/* Counters, read-only, wrap at 2^32 (13 to 18 saturate at 65535) */
#define SWR_COUNTER(index)          (0x0500u + 4u * (index))
#define SWR_CNT_DROP_BUSY           0u
#define SWR_CNT_DROP_NOEVT          1u
#define SWR_CNT_DROP_MAP            2u
#define SWR_CNT_DROP_SIZE           3u
#define SWR_CNT_DROP_OVFL           4u
#define SWR_CNT_DROP_COUNT          5u
#define SWR_CNT_DROP_INCMP          6u
#define SWR_CNT_MEAS_DONE           7u
#define SWR_CNT_MEAS_INVALID        8u
#define SWR_CNT_FTAB_EVICT          9u
#define SWR_CNT_FTAB_CLAIM_LOST     10u
#define SWR_CNT_FTAB_ORPHAN         11u
#define SWR_CNT_INGEST_MARK_LOST    12u
#define SWR_CNT_MATCH_DUP           13u
#define SWR_CNT_MATCH_STALE         14u
#define SWR_CNT_MATCH_OOO           15u
#define SWR_CNT_MATCH_NO_BURST      16u
#define SWR_CNT_MATCH_UNMATCHED     17u
#define SWR_CNT_MATCH_PROTOCOL      18u
#define SWR_CNT_AVG_BURSTS          19u
#define SWR_CNT_AVG_ORPHANS         20u
#define SWR_CNT_HOST_EXCHANGES      24u
#define SWR_CNT_HOST_SUMMARIES      25u
#define SWR_CNT_HOST_DELIVERED      26u
#define SWR_CNT_HOST_RING_ERR       27u
#define SWR_CNT_HOST_STRAY          28u
#define SWR_CNT_INTEG_LEAD          32u
#define SWR_CNT_INTEG_SPREAD        33u
#define SWR_CNT_INTEG_PREPATH       34u
#define SWR_CNT_INTEG_RTT_FLOOR     35u
#define SWR_CNT_NUM                 36u

/* Results */
#define SWR_RES_STATUS              0x0600u
#define SWR_RES_STATUS_RECORDS(v)   ((v) & 0xFFFFu)
#define SWR_RES_STATUS_WORD(v)      (((v) >> 16) & 0x7u)

/* AP-lite result FIFO: eight reads pop one record */
#define SWR_RES_DATA                0x0640u

/* AP-full result ring */
#define SWR_RING_CTRL               0x0610u
#define SWR_RING_STATUS             0x0614u
#define SWR_RING_BASE_LO            0x0618u
#define SWR_RING_BASE_HI            0x061Cu
#define SWR_RING_SIZE               0x0620u
#define SWR_RING_WR_INDEX           0x0624u
#define SWR_RING_RD_INDEX           0x0628u
#define SWR_RING_CTRL_ENABLE        (1u << 0)
#define SWR_RING_CTRL_CACHE(c)      (((uint32_t)(c) & 0xFu) << 4)
#define SWR_RING_CTRL_PROT(p)       (((uint32_t)(p) & 0x7u) << 8)
#define SWR_RING_STATUS_IDLE        (1u << 0)
#define SWR_RING_STATUS_ERROR       (1u << 1)
#define SWR_RING_STATUS_RUNNING     (1u << 2)
#define SWR_RING_STATUS_BRESP(v)    (((v) >> 8) & 0x3u)
#define SWR_RING_LOG2_MIN           2u
#define SWR_RING_LOG2_MAX           16u
#define SWR_RECORD_BYTES            32u

/* Table windows */
#define SWR_WIN_TONE(word)          (0x2000u + 4u * (word))
#define SWR_WIN_PULSE(map, word)    (0x3000u + 128u * (map) + 4u * (word))
#define SWR_WIN_SESSION(s, word)    (0x4000u + 32u * (s) + 4u * (word))
#define SWR_WIN_ACTION(s)           (0x6000u + 4u * (s))

/* Record types and status codes */
#define SWR_REC_NONE                0u
#define SWR_REC_EXCHANGE            1u
#define SWR_REC_SUMMARY             2u

#define SWR_XST_COMPLETE            0u
#define SWR_XST_FAILED              1u
#define SWR_XST_TIMEOUT             2u
#define SWR_XST_INVALID             3u
#define SWR_XST_NO_REPORT           4u
#define SWR_XST_ABORTED             5u
#define SWR_XST_TB_STEP             6u

#define SWR_SST_VALID               0u
#define SWR_SST_INVALID             1u
#define SWR_SST_ABORTED             2u

/* Record fields as (lowest bit, width) of the 256-bit record, word 0 lowest */
#define SWR_REC_TYPE                0, 4
#define SWR_REC_STATUS              4, 4
#define SWR_REC_SESSION             8, 8

#define SWR_XREC_TOKEN              16, 8
#define SWR_XREC_ROLE               24, 1
#define SWR_XREC_TOA_VALID          25, 1
#define SWR_XREC_TOA_CHAIN          26, 2
#define SWR_XREC_RETRIES            28, 4
#define SWR_XREC_T1                 32, 48
#define SWR_XREC_T2                 80, 48
#define SWR_XREC_T3                 128, 48
#define SWR_XREC_T4                 176, 48
#define SWR_XREC_LOS_RATIO          224, 8
#define SWR_XREC_SNR                232, 8
#define SWR_XREC_BURST_SEQ          240, 12
#define SWR_XREC_INTEGRITY          252, 4

#define SWR_SREC_N_EXCHANGES        16, 6
#define SWR_SREC_N_DROPPED          22, 6
#define SWR_SREC_N_STORED           28, 6
#define SWR_SREC_N_USED             34, 6
#define SWR_SREC_RTT_MEAN           40, 40
#define SWR_SREC_RTT_MIN            80, 32
#define SWR_SREC_VARIANCE           112, 48
#define SWR_SREC_BURST_SEQ          160, 16
#define SWR_SREC_INTEGRITY          176, 4
#define SWR_SREC_N_FLAGGED          180, 6

/* Read a field of up to 64 bits from a record held as eight words */
static inline uint64_t swr_record_field(const uint32_t record[8], unsigned lsb, unsigned width)
{
    uint64_t value = 0;
    for (unsigned bit = 0; bit < width; bit++) {
        unsigned position = lsb + bit;
        value |= (uint64_t)((record[position / 32u] >> (position % 32u)) & 1u) << bit;
    }
    return value;
}

#endif /* SWR_FTM_REGS_H */

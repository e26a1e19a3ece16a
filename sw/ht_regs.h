#ifndef HT_REGS_H
#define HT_REGS_H

#include <stdint.h>

/* register offsets */
#define HT_ID 0x000u
#define HT_STATUS 0x008u
#define HT_IRQ_STATUS 0x00Cu
#define HT_IRQ_ENABLE 0x010u
#define HT_DOORBELL 0x014u
#define HT_RING_BASE_LO 0x020u
#define HT_RING_BASE_HI 0x024u
#define HT_RING_SIZE 0x028u
#define HT_RING_WR 0x02Cu
#define HT_RING_RD 0x030u
#define HT_RING_RSV 0x034u
#define HT_STAT_PASSES 0x040u
#define HT_STAT_RERUNS 0x044u
#define HT_STAT_ABORTS 0x048u
#define HT_STAT_DEPTH 0x04Cu

#define HT_ID_VALUE 0x48540100u

/* status */
#define HT_STATUS_JOBS_MASK 0x7u
#define HT_STATUS_RUNNING (1u << 3)
#define HT_STATUS_RING_WAIT (1u << 4)

/* interrupt status and enable */
#define HT_IRQ_DONE (1u << 0)
#define HT_IRQ_ERROR (1u << 1)

/* ring */
#define HT_RING_BASE_LO_MASK 0xFFFFFFF0u
#define HT_RING_BASE_HI_MASK 0xFFu
#define HT_RING_IDX_MASK 0xFFFFu
#define HT_RING_SIZE_MAX 32768u
#define HT_RECORD_BYTES 16u

/* job staging window, word w at HT_JOB(w) */
#define HT_JOB_BASE 0x100u
#define HT_JOB(w) (HT_JOB_BASE + 4u * (uint32_t)(w))
#define HT_JOB_LLR_LO 0u
#define HT_JOB_LLR_HI 1u
#define HT_JOB_SIZE 2u
#define HT_JOB_RNTI01 3u
#define HT_JOB_RNTI23 4u
#define HT_JOB_LINE(list8, level_index) (5u + 5u * (uint32_t)(list8) + (uint32_t)(level_index))
#define HT_JOB_CAND(i) (16u + (uint32_t)(i))
#define HT_JOB_CAND_MAX 48u
#define HT_JOB_RNTI_MAX 4u
#define HT_JOB_LLR_LO_ALIGN_MASK 0xFu
#define HT_JOB_LLR_HI_MASK 0xFFu

#define HT_JOB_SIZE_WORD(cands, rntis) (((uint32_t)(cands) & 0x3Fu) | (((uint32_t)(rntis) & 0x7u) << 8))
#define HT_JOB_LINE_WORD(offset, rerun, slope) \
  ((((uint32_t)(offset) & 0xFFFFu) << 16) | (((uint32_t)(rerun) & 0xFFu) << 8) | ((uint32_t)(slope) & 0xFFu))
#define HT_JOB_LINE_OFF 0xFFFF0000u
#define HT_JOB_LINE_OPEN 0xFFFFu
#define HT_JOB_LINE_RERUN_UNIT 64u
#define HT_JOB_CAND_WORD(first_cce, level, a) \
  (((uint32_t)(first_cce) & 0xFFu) | (((uint32_t)(level) & 0x1Fu) << 8) | (((uint32_t)(a) & 0x7Fu) << 16))

/* record, word 0 */
#define HT_REC_STATUS(w0) ((w0) & 0x7u)
#define HT_REC_RERUN(w0) (((w0) >> 3) & 0x1u)
#define HT_REC_ABORT(w0) (((w0) >> 4) & 0x1u)
#define HT_REC_RNTI_IDX(w0) (((w0) >> 8) & 0x3u)
#define HT_REC_CAND(w0) (((w0) >> 10) & 0x3Fu)
#define HT_REC_METRIC(w0) (((w0) >> 16) & 0xFFFFu)
#define HT_REC_DUP_OF(w1) ((w1) & 0x3Fu)

enum ht_rec_status {
  HT_ST_NOT_FOUND = 0,
  HT_ST_FOUND = 1,
  HT_ST_DUPLICATE = 2,
  HT_ST_BUS_ERROR = 3,
  HT_ST_CONFIG_ERROR = 4
};

#endif

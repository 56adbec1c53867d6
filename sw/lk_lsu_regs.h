#ifndef LK_LSU_REGS_H
#define LK_LSU_REGS_H

/* Byte offsets in the register window */
#define LK_LSU_CONFIG 0x000u
#define LK_LSU_CONTROL 0x004u
#define LK_LSU_STATUS 0x008u
#define LK_LSU_CNT_BASE 0x100u
#define LK_LSU_CNT_THREAD_STRIDE 0x040u
#define LK_LSU_CNT(thread, counter) \
  (LK_LSU_CNT_BASE + (thread) * LK_LSU_CNT_THREAD_STRIDE + (counter) * 4u)

/* CONFIG fields, read-only */
#define LK_LSU_CONFIG_LQ_SHIFT 0
#define LK_LSU_CONFIG_LQ_MASK 0xffu
#define LK_LSU_CONFIG_SQ_SHIFT 8
#define LK_LSU_CONFIG_SQ_MASK 0xffu
#define LK_LSU_CONFIG_FLT_LOG2_SHIFT 16
#define LK_LSU_CONFIG_FLT_LOG2_MASK 0xfu
#define LK_LSU_CONFIG_THREADS_SHIFT 20
#define LK_LSU_CONFIG_THREADS_MASK 0xfu

/* CONTROL fields */
#define LK_LSU_CONTROL_MDP_EN (1u << 0)
#define LK_LSU_CONTROL_FULL_SEARCH(thread) (1u << (8 + (thread)))
#define LK_LSU_CONTROL_SSIT_CLEAR_SHIFT 16
#define LK_LSU_CONTROL_SSIT_CLEAR_MASK 0x1fu /* clear every 2^N cycles, 0 never */
#define LK_LSU_CONTROL_RESET 0x00140001u

/* STATUS fields, read-only */
#define LK_LSU_STATUS_FLT_MODE(thread) (1u << (thread)) /* full-search mode after saturation */

/* Counters of each thread, 32 bits, wrapping */
#define LK_LSU_THREADS 2
#define LK_LSU_COUNTERS 16
#define LK_LSU_CNT_LOADS 0
#define LK_LSU_CNT_STORES 1
#define LK_LSU_CNT_REPLAY_BANK 2
#define LK_LSU_CNT_REPLAY_TLB 3
#define LK_LSU_CNT_REPLAY_MSHR 4
#define LK_LSU_CNT_REPLAY_STDATA 5
#define LK_LSU_CNT_REPLAY_PARTIAL 6
#define LK_LSU_CNT_REPLAY_ATOMIC 7
#define LK_LSU_CNT_REPLAY_MISS 8
#define LK_LSU_CNT_REPLAY_PROBE 9
#define LK_LSU_CNT_VIOLATIONS 10
#define LK_LSU_CNT_FLUSHES 11
#define LK_LSU_CNT_MISSES 12
#define LK_LSU_CNT_FLT_PROBES 13
#define LK_LSU_CNT_LQ_SEARCHES 14
#define LK_LSU_CNT_NEEDLESS 15

#endif

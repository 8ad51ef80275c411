#ifndef KOK_VPU_H
#define KOK_VPU_H

/* VLENB of each build */
#define KOK_VLENB_LARGE 128u
#define KOK_VLENB_SMALL 32u

/* Response kinds (resp_kind) */
#define KOK_RESP_DONE   0u
#define KOK_RESP_SCALAR 1u
#define KOK_RESP_VL     2u
#define KOK_RESP_TRAP   3u

/* Trap causes (resp_cause) */
#define KOK_CAUSE_ILLEGAL_INSN     2u
#define KOK_CAUSE_LOAD_ACCESS      5u
#define KOK_CAUSE_STORE_ACCESS     7u
#define KOK_CAUSE_LOAD_PAGE_FAULT  13u
#define KOK_CAUSE_STORE_PAGE_FAULT 15u

/* MMU response fault codes (mmu_resp_fault) */
#define KOK_MMU_OK           0u
#define KOK_MMU_PAGE_FAULT   1u
#define KOK_MMU_ACCESS_FAULT 2u

/* Trace event kinds (trace_kind, two bits per slot) */
#define KOK_TRACE_ALLOCATE 0u
#define KOK_TRACE_HIT      1u
#define KOK_TRACE_EVICT    2u

/* Trace slots, one event each per cycle */
#define KOK_TRACE_SLOTS          4u
#define KOK_TRACE_SLOT_EVICT     0u
#define KOK_TRACE_SLOT_ALLOCATE  1u
#define KOK_TRACE_SLOT_LOAD_HIT  2u
#define KOK_TRACE_SLOT_STORE_HIT 3u

/* Counter indices (counter_index) */
#define KOK_CNT_CYCLES       0u
#define KOK_CNT_INSTRUCTIONS 1u
#define KOK_CNT_UOPS         2u
#define KOK_CNT_TRAPS        3u
#define KOK_CNT_LOOKUPS      4u
#define KOK_CNT_HITS         5u
#define KOK_CNT_MISSES       6u
#define KOK_CNT_JOINS        7u
#define KOK_CNT_ALLOCATIONS  8u
#define KOK_CNT_EVICTIONS    9u
#define KOK_CNT_NO_ALLOCATE  10u
#define KOK_CNT_ALL_PINNED   11u
#define KOK_CNT_AXI_READS    12u
#define KOK_CNT_AXI_WRITES   13u
#define KOK_CNT_BUS_ERRORS   14u
#define KOK_CNT_TLB_MISSES   15u
#define KOK_COUNTERS         16u

#endif

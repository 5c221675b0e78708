/* =============================================================================
 * cht_model_select_int.h : selection and statistics model state
 * ========================================================================== */

#ifndef CHT_MODEL_SELECT_INT_H
#define CHT_MODEL_SELECT_INT_H

#include <stdint.h>

#include "cht_model_select.h"

#define TABLE_GATE        4u
#define TABLE_SHAPER      7u
#define TABLE_STAT_ADMIT  8u
#define TABLE_STAT_SQ     9u
#define TABLE_STAT_TQ     10u
#define GATE_SCHEDULE     16u
#define GATE_TIMING       17u
#define GATE_STRIDE       32u
#define LIST_ENTRIES      16u
#define SWAPS_MAX         CHT_SELECT_SWAPS
#define MAC_QUEUE_MAX     4096u
#define HISTORY           4096u
#define EXPRESS_SPANS     64u

#define ADDR_COMMAND      0x0030u
#define ADDR_TBL_COMMAND  0x0098u
#define COMMAND_SWAP      4u

typedef struct {
    unsigned algorithm;
    int      preemptable;
    uint32_t idle_slope;
    unsigned hi_credit;
    unsigned lo_credit;
    unsigned quantum;
} shaper_entry_t;

typedef struct {
    unsigned mask;
    int      hold;
    uint32_t interval;
} list_entry_t;

typedef struct {
    uint64_t base_time;
    uint32_t cycle_time;
    unsigned last_entry;
    int      enable;
    unsigned hold_mask;
    unsigned lead;
    uint32_t ns_per_byte;
    unsigned bytes_per_ns;
} port_gate_t;

typedef struct {
    shaper_entry_t shaper[CHT_MAX_PORTS * CHT_NUM_TC];
    list_entry_t   list[CHT_MAX_PORTS][LIST_ENTRIES];
    port_gate_t    gate[CHT_MAX_PORTS];
} bank_t;

/* A swap executed in the core between two synchronized times, with the
 * contents of the bank that became active */
typedef struct {
    uint64_t earliest;
    uint64_t latest;
    uint64_t cycle_earliest;
    uint64_t cycle_latest;
    unsigned bank;
    bank_t   contents;
} swap_t;

typedef struct {
    unsigned traffic_class;
    unsigned length;
    uint64_t select_first;
} mac_item_t;

/* Wire time of an express frame in synchronized time */
typedef struct {
    uint64_t first;
    uint64_t last;
} span_t;

typedef struct {
    uint64_t admitted;
    uint64_t admitted_bytes;
    uint64_t marked;
    uint64_t dropped;
} stream_stats_t;

typedef struct {
    uint64_t enqueued;
    uint64_t released;
    uint64_t late;
    uint64_t rechecks;
} sq_stats_t;

typedef struct {
    uint64_t frames;
    uint64_t bytes;
} tq_stats_t;

struct cht_select {
    cht_build_t build;
    bank_t      bank[2];
    unsigned    active_bank;

    /* Entry 0 holds the banks at reset, so SWAPS_MAX + 1 entries */
    swap_t  *swaps;
    unsigned swap_count;
    unsigned swap_writes;
    unsigned swap_most;
    uint64_t sync_cycle;
    uint64_t sync_time;
    double   ns_per_cycle;
    unsigned apb_window;

    mac_item_t mac_queue[CHT_MAX_PORTS][CHT_CHANNELS][MAC_QUEUE_MAX];
    unsigned   mac_head[CHT_MAX_PORTS][CHT_CHANNELS];
    unsigned   mac_count[CHT_MAX_PORTS][CHT_CHANNELS];

    /* Synchronized time, its valid bit and the hold levels seen, by cycle */
    uint64_t history_stamp[HISTORY];
    uint64_t history_sync[HISTORY];
    uint8_t  history_valid[HISTORY];
    uint64_t history_invalid[HISTORY];
    uint32_t history_hold[HISTORY];
    uint64_t history_hold_cycle[HISTORY];
    uint64_t history_cycle;
    uint64_t history_count;
    uint64_t last_invalid;

    span_t   express[CHT_MAX_PORTS][EXPRESS_SPANS];
    unsigned express_next[CHT_MAX_PORTS];

    stream_stats_t *stream;
    sq_stats_t     *sq;
    tq_stats_t     *tq;
    uint8_t        *stream_used;
    uint8_t        *sq_used;
    uint8_t        *tq_used;
    int             unpredicted_marks;
};

static inline unsigned sq_count(const cht_build_t *build)
{
    return build->ports * build->ports * CHT_NUM_LC;
}

#endif

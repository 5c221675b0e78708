/* =============================================================================
 * cht_model_select.h : transmission selection, statistics and swap model
 * ========================================================================== */

#ifndef CHT_MODEL_SELECT_H
#define CHT_MODEL_SELECT_H

#include <stdint.h>

#include "cht_model.h"

#ifdef __cplusplus
extern "C" {
#endif

/* ==========================================================================
 * Selection algorithms
 * ========================================================================== */

#define CHT_GATE_ENTRIES_MAX 64
#define CHT_SELECT_SWAPS     64u

enum cht_class_kind {
    CHT_KIND_STRICT = 0,
    CHT_KIND_CBS    = 1,
    CHT_KIND_DRR    = 2
};

/* Idle slope as a fraction of the port rate, quantum in wire bytes */
typedef struct {
    unsigned kind[CHT_NUM_TC];
    double   idle[CHT_NUM_TC];
    unsigned quantum[CHT_NUM_TC];
} cht_port_sched_t;

/* Times in nanoseconds of synchronized time */
typedef struct {
    unsigned count;
    uint8_t  mask[CHT_GATE_ENTRIES_MAX];
    uint64_t interval[CHT_GATE_ENTRIES_MAX];
    uint64_t base;
    uint64_t cycle;
} cht_gate_list_t;

uint64_t cht_gate_cycle_length(const cht_gate_list_t *list);
uint64_t cht_gate_cycle_start(const cht_gate_list_t *list, uint64_t time);
uint64_t cht_gate_next_cycle_start(const cht_gate_list_t *list, uint64_t time);
unsigned cht_gate_mask_at(const cht_gate_list_t *list, uint64_t time, uint64_t *next_change);
int      cht_gate_span_open(const cht_gate_list_t *list, unsigned traffic_class, uint64_t first,
                            uint64_t last);

double cht_cbs_credit_after(double credit, double idle, double waiting, double sending);
void   cht_select_fluid_shares(const cht_port_sched_t *sched, const double offered[CHT_NUM_TC],
                               double share[CHT_NUM_TC]);
void   cht_select_port_run(const cht_port_sched_t *sched, const unsigned wire_length[CHT_NUM_TC],
                           const int backlogged[CHT_NUM_TC], double horizon,
                           double bytes[CHT_NUM_TC]);

/* ==========================================================================
 * Hooks from the scoreboard model
 * ========================================================================== */

typedef struct cht_select cht_select_t;

/* One fate of a descriptor as the ports show it */
typedef struct {
    int      stream_valid;
    uint32_t stream;
    int      routed;
    int      shaped;
    unsigned sq;
    unsigned port;
    unsigned traffic_class;
    unsigned length;
    unsigned bank;
    int      read;
    unsigned reason;
    int      marked;
} cht_fate_t;

cht_select_t *cht_select_create(const cht_build_t *build);
void          cht_select_destroy(cht_select_t *select);
void          cht_select_reset(cht_select_t *select);
int           cht_select_apb_write(cht_select_t *select, uint32_t addr, uint32_t data,
                                   uint64_t cycle, unsigned active_bank, unsigned table_select,
                                   unsigned table_index, const uint32_t table_data[4]);
void          cht_select_fate(cht_select_t *select, const cht_fate_t *fate);
void          cht_select_clock(cht_select_t *select, uint64_t cycle, uint64_t sync_time);
void          cht_select_set_apb_window(cht_select_t *select, unsigned cycles);
void          cht_select_mac_frame(cht_select_t *select, unsigned port, unsigned traffic_class,
                                   unsigned length);
void          cht_select_late(cht_select_t *select, unsigned sq);
void          cht_select_recheck(cht_select_t *select, unsigned sq, unsigned count);

/* Statistics expected after the traffic has drained. known is 0 for a word
 * that the model cannot predict. */
uint32_t cht_stats_expect(const cht_select_t *select, unsigned table, unsigned index,
                          unsigned word, int *known);
uint32_t cht_stats_mask(const cht_select_t *select, unsigned table, unsigned word);
unsigned cht_stats_used(const cht_select_t *select, unsigned table, unsigned *indexes,
                        unsigned capacity);

/* Gate check of one frame seen at the MAC. Returns 0 when the frame lies
 * in an open window of its class and writes the reason otherwise. */
int      cht_select_gate_frame(cht_select_t *select, unsigned port, uint64_t first,
                               uint64_t last, char *text, unsigned size);
uint64_t cht_select_new_cycle_start(const cht_select_t *select, unsigned port, int late);
int      cht_select_list_start(const cht_select_t *select, unsigned port,
                               uint64_t *base_time, uint64_t *leave);
double   cht_select_expected_share(const cht_select_t *select, unsigned port,
                                   unsigned traffic_class, unsigned backlogged,
                                   uint32_t ticks_per_byte);
void     cht_select_shaper(const cht_select_t *select, unsigned port, unsigned traffic_class,
                           unsigned *algorithm, double *idle, unsigned *hi_credit,
                           unsigned *quantum);

/* Bank contents by swap number and the gate view of one selection, for the
 * strict-priority check of the top-level testbench */
unsigned cht_select_swap_total(const cht_select_t *select);
unsigned cht_select_swap_writes(const cht_select_t *select);
unsigned cht_select_swap_most(const cht_select_t *select);
int      cht_select_bank_shaper(const cht_select_t *select, unsigned swap, unsigned port,
                                unsigned traffic_class, unsigned *algorithm,
                                uint32_t *idle_slope, unsigned *hi_credit, unsigned *lo_credit);
int      cht_select_bank_timing(const cht_select_t *select, unsigned swap, unsigned port,
                                unsigned *lead, uint32_t *ns_per_byte);
int      cht_select_gate_verdict(const cht_select_t *select, unsigned port,
                                 unsigned traffic_class, uint64_t s_view, uint64_t slack,
                                 double free_high, unsigned wire_low, unsigned wire_high);

/* Frame preemption */
unsigned cht_select_channels(const cht_select_t *select, unsigned port, unsigned traffic_class,
                             uint64_t first, uint64_t last);
void     cht_select_sync(cht_select_t *select, uint64_t cycle, uint64_t sync_time, int valid);
void     cht_select_hold_seen(cht_select_t *select, uint64_t cycle, uint32_t levels);
int      cht_select_hold_observed(const cht_select_t *select, uint64_t cycle, uint32_t *levels);
int      cht_select_hold_level(const cht_select_t *select, unsigned port, uint64_t cycle);
uint64_t cht_select_history_cycle(const cht_select_t *select);
void     cht_select_mac_frame_channel(cht_select_t *select, unsigned port, unsigned channel,
                                      unsigned traffic_class, unsigned length,
                                      uint64_t select_first);
int      cht_select_gate_frame_channel(cht_select_t *select, unsigned port, unsigned channel,
                                       uint64_t first, uint64_t last, char *text, unsigned size);

/* The selection state of a scoreboard model */
cht_select_t *cht_model_select(cht_model_t *model);

#ifdef __cplusplus
}
#endif

#endif

/* =============================================================================
 * cht_model_select.c : shapers, round robin and gate schedules
 * ========================================================================== */

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "cht_model_select.h"
#include "cht_model_select_int.h"
#include "svdpi.h"

/* ==========================================================================
 * Gate control lists
 * ========================================================================== */

uint64_t cht_gate_cycle_length(const cht_gate_list_t *list)
{
    uint64_t total = 0;
    unsigned i;

    if (list->cycle != 0)
        return list->cycle;
    for (i = 0; i < list->count; i++)
        total += list->interval[i];
    return total;
}

/* Start of the cycle that holds time. Before the base the first cycle
 * starts at the base. */
uint64_t cht_gate_cycle_start(const cht_gate_list_t *list, uint64_t time)
{
    uint64_t length = cht_gate_cycle_length(list);

    if (length == 0 || time < list->base)
        return list->base;
    return list->base + (time - list->base) / length * length;
}

uint64_t cht_gate_next_cycle_start(const cht_gate_list_t *list, uint64_t time)
{
    uint64_t length = cht_gate_cycle_length(list);
    uint64_t start  = cht_gate_cycle_start(list, time);

    if (length == 0 || time < list->base)
        return list->base;
    return start == time ? start : start + length;
}

/* Entry in force at time and the time of the next change, -1 before the
 * base or for an empty list. Entries past the cycle length are cut, and a
 * cycle longer than the entries keeps the last entry. */
static int gate_entry_at(const cht_gate_list_t *list, uint64_t time, uint64_t *next_change)
{
    uint64_t length = cht_gate_cycle_length(list);
    uint64_t start;
    uint64_t offset;
    uint64_t edge = 0;
    unsigned i;

    if (list->count == 0 || length == 0 || time < list->base) {
        if (next_change)
            *next_change = list->count == 0 || length == 0 ? UINT64_MAX : list->base;
        return -1;
    }
    start  = cht_gate_cycle_start(list, time);
    offset = time - start;
    for (i = 0; i < list->count; i++) {
        edge += list->interval[i];
        if (offset < edge || i + 1 == list->count) {
            if (next_change)
                *next_change = start + (edge < length && offset < edge ? edge : length);
            return (int)i;
        }
    }
    if (next_change)
        *next_change = start + length;
    return (int)list->count - 1;
}

/* Mask in force at time and the time of the next change */
unsigned cht_gate_mask_at(const cht_gate_list_t *list, uint64_t time, uint64_t *next_change)
{
    int entry = gate_entry_at(list, time, next_change);

    return entry < 0 ? 0xFFu : list->mask[entry];
}

/* Class open at every time from first to last inclusive */
int cht_gate_span_open(const cht_gate_list_t *list, unsigned traffic_class, uint64_t first,
                       uint64_t last)
{
    uint64_t time = first;

    for (;;) {
        uint64_t next;
        unsigned mask = cht_gate_mask_at(list, time, &next);

        if (!((mask >> traffic_class) & 1u))
            return 0;
        if (next > last)
            return 1;
        time = next;
    }
}

/* ==========================================================================
 * Credit-based shaper
 * ========================================================================== */

/* Credit in wire bytes after a class has waited and then sent, with the
 * port rate as one byte per unit of time */
double cht_cbs_credit_after(double credit, double idle, double waiting, double sending)
{
    return credit + idle * waiting + (idle - 1.0) * sending;
}

/* ==========================================================================
 * Expected shares, fluid model
 * ========================================================================== */
/* Strict and shaped classes are served from the highest class down, each
 * taking what it offers up to its slope. The round-robin classes then share
 * what is left in proportion to their quanta, as water filling over their
 * offered loads. Shares are fractions of the port rate. */

void cht_select_fluid_shares(const cht_port_sched_t *sched, const double offered[CHT_NUM_TC],
                             double share[CHT_NUM_TC])
{
    double   remaining = 1.0;
    int      active[CHT_NUM_TC];
    unsigned tc;
    int      changed;

    for (tc = 0; tc < CHT_NUM_TC; tc++)
        share[tc] = 0.0;
    for (tc = CHT_NUM_TC; tc-- > 0;) {
        double take;

        if (sched->kind[tc] == CHT_KIND_DRR)
            continue;
        take = offered[tc];
        if (sched->kind[tc] == CHT_KIND_CBS && take > sched->idle[tc])
            take = sched->idle[tc];
        if (take > remaining)
            take = remaining;
        share[tc] = take;
        remaining -= take;
    }

    for (tc = 0; tc < CHT_NUM_TC; tc++)
        active[tc] = sched->kind[tc] == CHT_KIND_DRR && offered[tc] > 0.0 &&
                     sched->quantum[tc] > 0;
    do {
        double weight = 0.0;

        changed = 0;
        for (tc = 0; tc < CHT_NUM_TC; tc++)
            if (active[tc])
                weight += sched->quantum[tc];
        if (weight == 0.0)
            break;
        for (tc = 0; tc < CHT_NUM_TC; tc++) {
            if (active[tc] && offered[tc] <= remaining * sched->quantum[tc] / weight) {
                share[tc] = offered[tc];
                remaining -= offered[tc];
                active[tc] = 0;
                changed    = 1;
            }
        }
        if (!changed)
            for (tc = 0; tc < CHT_NUM_TC; tc++)
                if (active[tc])
                    share[tc] = remaining * sched->quantum[tc] / weight;
    } while (changed);
}

/* ==========================================================================
 * Port run, frame by frame
 * ========================================================================== */
/* Every backlogged class always has a head of its fixed wire length, and
 * time is in wire bytes. Credits accrue at the idle slope for every shaped
 * class and a sent frame is charged at once. The round-robin pointer stays
 * on a class while its deficit is 0 or more, and a visit adds one quantum
 * before the frame is charged. */

void cht_select_port_run(const cht_port_sched_t *sched, const unsigned wire_length[CHT_NUM_TC],
                         const int backlogged[CHT_NUM_TC], double horizon,
                         double bytes[CHT_NUM_TC])
{
    double   credit[CHT_NUM_TC];
    double   deficit[CHT_NUM_TC];
    double   now     = 0.0;
    unsigned pointer = 0;
    unsigned tc;

    for (tc = 0; tc < CHT_NUM_TC; tc++) {
        credit[tc]  = 0.0;
        deficit[tc] = 0.0;
        bytes[tc]   = 0.0;
    }

    while (now < horizon) {
        int    chosen = -1;
        double length;

        /* Strict and shaped classes */
        for (tc = CHT_NUM_TC; tc-- > 0;) {
            if (!backlogged[tc] || sched->kind[tc] == CHT_KIND_DRR)
                continue;
            if (sched->kind[tc] == CHT_KIND_CBS && credit[tc] < 0.0)
                continue;
            chosen = (int)tc;
            break;
        }

        /* Round robin below them */
        if (chosen < 0) {
            if (backlogged[pointer] && sched->kind[pointer] == CHT_KIND_DRR &&
                deficit[pointer] >= 0.0) {
                chosen = (int)pointer;
            } else {
                unsigned step;
                for (step = 1; step <= CHT_NUM_TC; step++) {
                    unsigned next = (pointer + step) % CHT_NUM_TC;
                    if (backlogged[next] && sched->kind[next] == CHT_KIND_DRR) {
                        pointer = next;
                        deficit[next] += sched->quantum[next];
                        chosen = (int)next;
                        break;
                    }
                }
            }
            if (chosen >= 0)
                deficit[chosen] -= wire_length[chosen];
        }

        /* Idle until the first shaped credit is back to zero */
        if (chosen < 0) {
            double wait = horizon - now;
            for (tc = 0; tc < CHT_NUM_TC; tc++)
                if (backlogged[tc] && sched->kind[tc] == CHT_KIND_CBS && sched->idle[tc] > 0.0 &&
                    -credit[tc] / sched->idle[tc] < wait)
                    wait = -credit[tc] / sched->idle[tc];
            for (tc = 0; tc < CHT_NUM_TC; tc++)
                if (backlogged[tc] && sched->kind[tc] == CHT_KIND_CBS) {
                    credit[tc] = cht_cbs_credit_after(credit[tc], sched->idle[tc], wait, 0.0);
                    if (fabs(credit[tc]) < 1e-9)
                        credit[tc] = 0.0;
                }
            now += wait;
            continue;
        }

        length = wire_length[chosen];
        for (tc = 0; tc < CHT_NUM_TC; tc++) {
            if (!backlogged[tc] || sched->kind[tc] != CHT_KIND_CBS)
                continue;
            if ((int)tc == chosen)
                credit[tc] = cht_cbs_credit_after(credit[tc], sched->idle[tc], 0.0, length);
            else
                credit[tc] = cht_cbs_credit_after(credit[tc], sched->idle[tc], length, 0.0);
        }
        bytes[chosen] += length;
        now += length;
    }
}

/* ==========================================================================
 * Tables as programmed
 * ========================================================================== */

static void bank_reset(bank_t *bank, const cht_build_t *build)
{
    unsigned port;

    memset(bank->shaper, 0, sizeof bank->shaper);
    for (port = 0; port < CHT_MAX_PORTS; port++) {
        port_gate_t *gate = &bank->gate[port];
        memset(gate, 0, sizeof *gate);
        gate->hold_mask    = 0xFFu;
        gate->ns_per_byte  = build->ports == 16 ? 0x00CCCCu : 0x033333u;
        gate->bytes_per_ns = build->ports == 16 ? 0x1400u : 0x0500u;
    }
}

cht_select_t *cht_select_create(const cht_build_t *build)
{
    cht_select_t *select = (cht_select_t *)calloc(1, sizeof(cht_select_t));

    select->build        = *build;
    select->swaps        = (swap_t *)calloc(SWAPS_MAX + 1, sizeof(swap_t));
    select->stream       = (stream_stats_t *)calloc(build->streams, sizeof(stream_stats_t));
    select->sq           = (sq_stats_t *)calloc(sq_count(build), sizeof(sq_stats_t));
    select->tq           = (tq_stats_t *)calloc(build->ports * CHT_NUM_TC, sizeof(tq_stats_t));
    select->stream_used  = (uint8_t *)calloc(build->streams, 1);
    select->sq_used      = (uint8_t *)calloc(sq_count(build), 1);
    select->tq_used      = (uint8_t *)calloc(build->ports * CHT_NUM_TC, 1);
    select->ns_per_cycle = 2.083;
    select->apb_window   = 64;
    cht_select_reset(select);
    return select;
}

void cht_select_destroy(cht_select_t *select)
{
    if (select == NULL)
        return;
    free(select->swaps);
    free(select->stream);
    free(select->sq);
    free(select->tq);
    free(select->stream_used);
    free(select->sq_used);
    free(select->tq_used);
    free(select);
}

/* List entries are not cleared by a reset, everything else is */
void cht_select_reset(cht_select_t *select)
{
    const cht_build_t *build = &select->build;
    list_entry_t       lists[2][CHT_MAX_PORTS][LIST_ENTRIES];
    unsigned           b;

    for (b = 0; b < 2; b++)
        memcpy(lists[b], select->bank[b].list, sizeof lists[b]);
    for (b = 0; b < 2; b++) {
        bank_reset(&select->bank[b], build);
        memcpy(select->bank[b].list, lists[b], sizeof lists[b]);
    }
    select->active_bank             = 0;
    select->swap_count              = 1;
    select->swap_writes             = 0;
    select->swaps[0].earliest       = 0;
    select->swaps[0].latest         = 0;
    select->swaps[0].cycle_earliest = 0;
    select->swaps[0].cycle_latest   = 0;
    select->swaps[0].bank           = 0;
    select->swaps[0].contents       = select->bank[0];
    memset(select->mac_head, 0, sizeof select->mac_head);
    memset(select->mac_count, 0, sizeof select->mac_count);
    memset(select->express, 0, sizeof select->express);
    memset(select->express_next, 0, sizeof select->express_next);
    memset(select->stream, 0, build->streams * sizeof(stream_stats_t));
    memset(select->sq, 0, sq_count(build) * sizeof(sq_stats_t));
    memset(select->tq, 0, build->ports * CHT_NUM_TC * sizeof(tq_stats_t));
    select->unpredicted_marks = 0;
}

void cht_select_clock(cht_select_t *select, uint64_t cycle, uint64_t sync_time)
{
    if (select->sync_cycle != 0 && cycle > select->sync_cycle + 1000)
        select->ns_per_cycle = (double)(sync_time - select->sync_time) /
                               (double)(cycle - select->sync_cycle);
    if (select->sync_cycle == 0 || cycle > select->sync_cycle + 1000) {
        select->sync_cycle = cycle;
        select->sync_time  = sync_time;
    }
}

static uint64_t sync_at(const cht_select_t *select, uint64_t cycle)
{
    double offset = ((double)cycle - (double)select->sync_cycle) * select->ns_per_cycle;

    if (select->sync_cycle == 0)
        return 0;
    return (uint64_t)((double)select->sync_time + offset);
}

static uint64_t field(const uint32_t words[4], unsigned low, unsigned width)
{
    uint64_t value = 0;
    unsigned bit;

    for (bit = 0; bit < width; bit++)
        value |= (uint64_t)((words[(low + bit) / 32] >> ((low + bit) % 32)) & 1u) << bit;
    return value;
}

static void table_write(cht_select_t *select, unsigned bank_number, unsigned table,
                        unsigned index, const uint32_t words[4])
{
    bank_t  *bank  = &select->bank[bank_number];
    unsigned ports = select->build.ports;

    if (table == TABLE_SHAPER && index < ports * CHT_NUM_TC) {
        shaper_entry_t *entry = &bank->shaper[index];
        entry->algorithm   = (unsigned)field(words, 0, 2);
        entry->preemptable = (int)field(words, 2, 1);
        entry->idle_slope = (uint32_t)field(words, 32, 24);
        entry->hi_credit  = (unsigned)field(words, 64, 16);
        entry->lo_credit  = (unsigned)field(words, 80, 16);
        entry->quantum    = (unsigned)field(words, 96, 16);
    } else if (table == TABLE_GATE && index / GATE_STRIDE < ports) {
        unsigned     port = index / GATE_STRIDE;
        unsigned     k    = index % GATE_STRIDE;
        port_gate_t *gate = &bank->gate[port];
        if (k < LIST_ENTRIES) {
            bank->list[port][k].mask     = (unsigned)field(words, 0, 8);
            bank->list[port][k].hold     = (int)field(words, 8, 1);
            bank->list[port][k].interval = (uint32_t)field(words, 32, 32);
        } else if (k == GATE_SCHEDULE) {
            gate->base_time  = field(words, 0, 64);
            gate->cycle_time = (uint32_t)field(words, 64, 32);
            gate->last_entry = (unsigned)field(words, 96, 4);
            gate->enable     = (int)field(words, 100, 1);
        } else if (k == GATE_TIMING) {
            gate->hold_mask    = (unsigned)field(words, 0, 8);
            gate->lead         = (unsigned)field(words, 32, 16);
            gate->ns_per_byte  = (uint32_t)field(words, 64, 24);
            gate->bytes_per_ns = (unsigned)field(words, 96, 16);
        }
    }
}

static void stats_write(cht_select_t *select, unsigned table, unsigned index,
                        const uint32_t words[4])
{
    if (table == TABLE_STAT_ADMIT && index < select->build.streams) {
        stream_stats_t *stats = &select->stream[index];
        stats->admitted       = field(words, 0, 32);
        stats->admitted_bytes = field(words, 32, 40);
        stats->marked         = field(words, 72, 28);
        stats->dropped        = field(words, 100, 28);
        select->stream_used[index] = 1;
    } else if (table == TABLE_STAT_SQ && index < sq_count(&select->build)) {
        sq_stats_t *stats = &select->sq[index];
        stats->enqueued   = field(words, 0, 32);
        stats->released   = field(words, 32, 32);
        stats->late       = field(words, 64, 32);
        stats->rechecks   = field(words, 96, 32);
        select->sq_used[index] = 1;
    } else if (table == TABLE_STAT_TQ && index < select->build.ports * CHT_NUM_TC) {
        tq_stats_t *stats = &select->tq[index];
        stats->frames     = field(words, 0, 32);
        stats->bytes      = field(words, 32, 48);
        select->tq_used[index] = 1;
    }
}

/* Called for every APB write that completed without PSLVERR, after the
 * register model has taken it. Returns 0 for a swap that found no room in
 * the history, which the caller must report. */
int cht_select_apb_write(cht_select_t *select, uint32_t addr, uint32_t data, uint64_t cycle,
                         unsigned active_bank, unsigned table_select, unsigned table_index,
                         const uint32_t table_data[4])
{
    if (addr == ADDR_TBL_COMMAND && (data & 1u)) {
        table_write(select, active_bank ^ 1u, table_select, table_index, table_data);
        stats_write(select, table_select, table_index, table_data);
    }
    if (addr == ADDR_COMMAND && (data & COMMAND_SWAP)) {
        uint64_t window = (uint64_t)(select->apb_window * select->ns_per_cycle) + 4;
        uint64_t done   = sync_at(select, cycle);
        swap_t  *swap;

        select->active_bank = active_bank;
        select->swap_writes++;
        if (select->swap_writes > select->swap_most)
            select->swap_most = select->swap_writes;
        if (select->swap_count > SWAPS_MAX)
            return 0;

        swap                 = &select->swaps[select->swap_count++];
        swap->latest         = done;
        swap->earliest       = done > window ? done - window : 0;
        swap->cycle_latest   = cycle;
        swap->cycle_earliest = cycle > select->apb_window ? cycle - select->apb_window : 0;
        swap->bank           = active_bank;
        swap->contents       = select->bank[active_bank];
    }
    return 1;
}

void cht_select_set_apb_window(cht_select_t *select, unsigned cycles)
{
    select->apb_window = cycles;
}

/* ==========================================================================
 * Gate engine timeline
 * ========================================================================== */
/* The engine of one port is rebuilt from the swap history for each check.
 * A running list changes bank at the end of the cycle in whose last entry
 * the swap was not yet seen, and an idle or waiting engine takes the new
 * bank at once. A list whose base_time has passed when it leaves idle runs
 * from then on, in cycles at base_time + k * cycle_time. Each swap is known only within the APB window, so the
 * timeline is built once with every swap at its earliest time and once at
 * its latest. */

#define SEGMENTS_MAX ((SWAPS_MAX + 1) * 2 + 4)

typedef struct {
    uint64_t           from;
    uint64_t           to;
    int                run;
    unsigned           hold_mask;
    const bank_t      *bank;
    uint64_t           cycle_start;
    uint64_t           cycle_time;
} segment_t;

static uint64_t list_prefix(const bank_t *bank, unsigned port, unsigned entries)
{
    uint64_t total = 0;
    unsigned i;

    for (i = 0; i < entries && i < LIST_ENTRIES; i++)
        total += bank->list[port][i].interval;
    return total;
}

static unsigned timeline(const cht_select_t *select, unsigned port, int late,
                         segment_t *segments)
{
    unsigned count   = 0;
    unsigned current = 0;
    uint64_t time    = 0;
    int      running = 0;
    uint64_t start   = 0;
    unsigned run_swap = 0;

    for (;;) {
        const bank_t      *bank = &select->swaps[current].contents;
        const port_gate_t *gate = &bank->gate[port];
        uint64_t           next = UINT64_MAX;
        segment_t         *segment;

        if (count + 2 >= SEGMENTS_MAX)
            break;
        if (current + 1 < select->swap_count)
            next = late ? select->swaps[current + 1].latest : select->swaps[current + 1].earliest;
        if (next < time)
            next = time;

        if (!running) {
            uint64_t base = gate->base_time > time ? gate->base_time : time;

            /* A start time in the past runs at once, and its cycles keep
             * the phase of base_time. The engine steps through the entries
             * already past, which only removes windows. */
            segment            = &segments[count++];
            segment->from      = time;
            segment->run       = 0;
            segment->hold_mask = gate->hold_mask;
            segment->bank      = bank;
            if (!gate->enable || next <= base) {
                segment->to = next;
                if (next == UINT64_MAX)
                    break;
                time = next;
                current++;
                continue;
            }
            segment->to = base;
            running     = 1;
            run_swap    = current;
            start       = gate->base_time < base ? gate->base_time : base;
            time        = base;
        }

        {
            const bank_t *run_bank   = &select->swaps[run_swap].contents;
            uint64_t      cycle_time = run_bank->gate[port].cycle_time;
            unsigned      entries    = run_bank->gate[port].last_entry + 1;
            uint64_t      change;

            segment              = &segments[count++];
            segment->from        = time;
            segment->run         = 1;
            segment->bank        = run_bank;
            segment->hold_mask   = run_bank->gate[port].hold_mask;
            segment->cycle_start = start;
            segment->cycle_time  = cycle_time;
            if (next == UINT64_MAX || cycle_time == 0) {
                segment->to = UINT64_MAX;
                break;
            }
            {
                uint64_t cycle_begin = next < start ? start
                                                    : start + (next - start) / cycle_time * cycle_time;
                uint64_t last_begin  = cycle_begin + list_prefix(run_bank, port, entries - 1);
                change = next < last_begin ? cycle_begin + cycle_time
                                           : cycle_begin + 2 * cycle_time;
            }
            segment->to = change;
            time        = change;
            current++;
            if (select->swaps[current].contents.gate[port].enable) {
                run_swap = current;
                start    = change;
            } else {
                running = 0;
            }
        }
    }
    return count;
}

/* Mask of a segment at a time and the time of its next change */
static unsigned segment_mask(const segment_t *segment, unsigned port, uint64_t time,
                             uint64_t *change)
{
    cht_gate_list_t list;
    unsigned        i;
    uint64_t        next;
    unsigned        mask;

    if (!segment->run) {
        *change = segment->to;
        return segment->hold_mask;
    }
    memset(&list, 0, sizeof list);
    list.count = segment->bank->gate[port].last_entry + 1;
    for (i = 0; i < list.count; i++) {
        list.mask[i]     = (uint8_t)segment->bank->list[port][i].mask;
        list.interval[i] = segment->bank->list[port][i].interval;
    }
    list.base  = segment->cycle_start;
    list.cycle = segment->cycle_time;
    mask       = cht_gate_mask_at(&list, time, &next);
    *change    = next < segment->to ? next : segment->to;
    return mask;
}

/* 0 when the class is open over the span, and the first closed time */
static int span_check(const segment_t *segments, unsigned count, unsigned port,
                      unsigned traffic_class, uint64_t first, uint64_t last, uint64_t exempt,
                      uint64_t *closed_at, int *exempted)
{
    uint64_t time = first;
    unsigned s;

    *exempted = 0;
    for (s = 0; s + 1 < count; s++) {
        if (segments[s].run || !segments[s + 1].run)
            continue;
        if (segments[s].to + exempt > first && segments[s].to <= last) {
            *exempted = 1;
            return 0;
        }
    }
    for (s = 0; s < count && time <= last; s++) {
        while (time >= segments[s].from && time < segments[s].to && time <= last) {
            uint64_t change;
            unsigned mask = segment_mask(&segments[s], port, time, &change);
            if (!((mask >> traffic_class) & 1u)) {
                *closed_at = time;
                return 1;
            }
            time = change;
        }
    }
    return 0;
}

/* A frame that ends shortly after a change from the hold mask to a running
 * list may have been picked under the hold mask, which has no guard band */
static int near_list_start(const segment_t *segments, unsigned count, uint64_t first,
                           uint64_t last, uint64_t exempt)
{
    unsigned s;

    for (s = 0; s + 1 < count; s++) {
        if (segments[s].run || !segments[s + 1].run)
            continue;
        if (segments[s].to + exempt > first && segments[s].to <= last)
            return 1;
    }
    return 0;
}

static uint64_t exempt_time(const cht_select_t *select, unsigned port)
{
    const port_gate_t *gate = &select->swaps[select->swap_count - 1].contents.gate[port];

    return gate->lead + (uint64_t)((192.0 + 2.0 * 1550.0) * gate->ns_per_byte / 65536.0) + 64;
}

static int pop_item(cht_select_t *select, unsigned port, unsigned channel, mac_item_t *item)
{
    if (port >= select->build.ports || channel >= CHT_CHANNELS ||
        select->mac_count[port][channel] == 0)
        return 0;
    *item = select->mac_queue[port][channel][select->mac_head[port][channel]];
    select->mac_head[port][channel] = (select->mac_head[port][channel] + 1) % MAC_QUEUE_MAX;
    select->mac_count[port][channel]--;
    return 1;
}

static int gate_express(cht_select_t *select, unsigned port, const mac_item_t *item,
                        uint64_t first, uint64_t last, char *text, unsigned size)
{
    segment_t segments[SEGMENTS_MAX];
    unsigned  count;
    uint64_t  closed_early = 0;
    uint64_t  closed_late  = 0;
    uint64_t  exempt       = exempt_time(select, port);
    int       exempted;
    int       bad_early;
    int       bad_late;

    count     = timeline(select, port, 0, segments);
    bad_early = span_check(segments, count, port, item->traffic_class, first, last, exempt,
                           &closed_early, &exempted);
    if (exempted)
        return -1;
    if (!bad_early)
        return 0;
    count    = timeline(select, port, 1, segments);
    bad_late = span_check(segments, count, port, item->traffic_class, first, last, exempt,
                          &closed_late, &exempted);
    if (exempted)
        return -1;
    if (!bad_late)
        return 0;
    snprintf(text, size, "port %u class %u frame of %u bytes on the wire from %llu to %llu ns, "
             "gate closed at %llu ns", port, item->traffic_class, item->length,
             (unsigned long long)first, (unsigned long long)last,
             (unsigned long long)(closed_early > closed_late ? closed_early : closed_late));
    return 1;
}

int cht_select_gate_frame(cht_select_t *select, unsigned port, uint64_t first, uint64_t last,
                          char *text, unsigned size)
{
    return cht_select_gate_frame_channel(select, port, CHT_CHANNEL_EXPRESS, first, last, text,
                                         size);
}

/* Time at which the port's gate engine takes the newest bank, which is the
 * next cycle start of a running list and the swap itself otherwise */
uint64_t cht_select_new_cycle_start(const cht_select_t *select, unsigned port, int late)
{
    segment_t segments[SEGMENTS_MAX];
    unsigned  count = timeline(select, port, late, segments);
    unsigned  s;
    const bank_t *newest = &select->swaps[select->swap_count - 1].contents;

    for (s = 0; s < count; s++)
        if (segments[s].bank == newest)
            return segments[s].from;
    return 0;
}

/* Time at which the newest swap takes the port's engine out of idle, dated
 * at the swap's earliest execution, and the base_time of the list it starts */
int cht_select_list_start(const cht_select_t *select, unsigned port, uint64_t *base_time,
                          uint64_t *leave)
{
    segment_t     segments[SEGMENTS_MAX];
    const bank_t *newest = &select->swaps[select->swap_count - 1].contents;
    unsigned      count;
    unsigned      s;

    if (port >= select->build.ports)
        return 0;
    count = timeline(select, port, 0, segments);
    for (s = 1; s < count; s++) {
        if (segments[s].run && !segments[s - 1].run && segments[s - 1].bank == newest) {
            *base_time = segments[s].bank->gate[port].base_time;
            *leave     = segments[s - 1].from;
            return 1;
        }
    }
    return 0;
}

void cht_select_mac_frame(cht_select_t *select, unsigned port, unsigned traffic_class,
                          unsigned length)
{
    cht_select_mac_frame_channel(select, port, CHT_CHANNEL_EXPRESS, traffic_class, length, 0);
}

void cht_select_mac_frame_channel(cht_select_t *select, unsigned port, unsigned channel,
                                  unsigned traffic_class, unsigned length, uint64_t select_first)
{
    mac_item_t *item;
    unsigned    tail;

    if (port >= CHT_MAX_PORTS || channel >= CHT_CHANNELS ||
        select->mac_count[port][channel] == MAC_QUEUE_MAX)
        return;
    tail = (select->mac_head[port][channel] + select->mac_count[port][channel]) % MAC_QUEUE_MAX;
    item = &select->mac_queue[port][channel][tail];
    item->traffic_class = traffic_class;
    item->length        = length;
    item->select_first  = select_first;
    select->mac_count[port][channel]++;
}

/* ==========================================================================
 * Frame preemption
 * ========================================================================== */

#define STEPS_MAX     65536u
#define LOOKBACK_NS   (UINT64_C(1) << 26)
#define PAUSES_MAX    4096u
#define NO_CYCLE      UINT64_MAX

/* Channels that the preemptable bit of a class allows for a selection from
 * cycle first to cycle last. The contents of swap i are active from its
 * earliest execution to the cycle after the latest execution of swap i + 1. */
unsigned cht_select_channels(const cht_select_t *select, unsigned port, unsigned traffic_class,
                             uint64_t first, uint64_t last)
{
    unsigned allowed = 0;
    unsigned i;

    if (port >= select->build.ports || traffic_class >= CHT_NUM_TC)
        return 1u;
    for (i = 0; i < select->swap_count; i++) {
        uint64_t from = i == 0 ? 0 : select->swaps[i].cycle_earliest;
        uint64_t to   = i + 1 < select->swap_count ? select->swaps[i + 1].cycle_latest + 1
                                                   : UINT64_MAX;
        int      preemptable =
            select->swaps[i].contents.shaper[port * CHT_NUM_TC + traffic_class].preemptable;

        if (from <= last && first <= to)
            allowed |= preemptable ? 2u : 1u;
    }
    return allowed ? allowed : 1u;
}

/* ==========================================================================
 * Synchronized time and hold levels by cycle
 * ========================================================================== */

static int history_has(const cht_select_t *select, uint64_t cycle)
{
    return select->history_count != 0 && select->history_stamp[cycle % HISTORY] == cycle;
}

void cht_select_sync(cht_select_t *select, uint64_t cycle, uint64_t sync_time, int valid)
{
    unsigned index = (unsigned)(cycle % HISTORY);

    cht_select_clock(select, cycle, sync_time);
    if (select->history_count == 0) {
        unsigned i;
        for (i = 0; i < HISTORY; i++) {
            select->history_stamp[i]      = NO_CYCLE;
            select->history_hold_cycle[i] = NO_CYCLE;
        }
        select->last_invalid = NO_CYCLE;
    }
    if (!valid)
        select->last_invalid = cycle;
    select->history_stamp[index]   = cycle;
    select->history_sync[index]    = sync_time;
    select->history_valid[index]   = valid != 0;
    select->history_invalid[index] = select->last_invalid;
    if (cycle > select->history_cycle || select->history_count == 0)
        select->history_cycle = cycle;
    select->history_count++;
}

uint64_t cht_select_history_cycle(const cht_select_t *select)
{
    return select->history_count ? select->history_cycle : 0;
}

void cht_select_hold_seen(cht_select_t *select, uint64_t cycle, uint32_t levels)
{
    unsigned index = (unsigned)(cycle % HISTORY);

    if (select->history_count == 0)
        return;
    select->history_hold[index]       = levels;
    select->history_hold_cycle[index] = cycle;
}

int cht_select_hold_observed(const cht_select_t *select, uint64_t cycle, uint32_t *levels)
{
    unsigned index = (unsigned)(cycle % HISTORY);

    if (select->history_count == 0 || select->history_hold_cycle[index] != cycle)
        return 0;
    *levels = select->history_hold[index];
    return 1;
}

/* One fetch of the list RAM, 2P + 6 cycles, in nanoseconds with a margin */
static double fetch_ns(const cht_select_t *select)
{
    return (2.0 * select->build.ports + 6.0) * select->ns_per_cycle * 1.25 + 16.0;
}

/* Mask and hold level of a timeline at a time, and the time of the next
 * change. The level is -1 while the engine may still be fetching entry 0
 * of a list it has just started or stepping through the entries of a start
 * time in the past. Returns 0 past the end of the timeline. */
static int piece_at(const cht_select_t *select, const segment_t *segments, unsigned count,
                    unsigned port, uint64_t time, unsigned *mask, int *hold, uint64_t *change)
{
    const segment_t *segment = NULL;
    cht_gate_list_t  list;
    uint64_t         next;
    uint64_t         free_until = 0;
    unsigned         s;
    unsigned         i;
    int              entry;

    for (s = 0; s < count; s++) {
        if (time >= segments[s].from && time < segments[s].to) {
            segment = &segments[s];
            break;
        }
    }
    if (segment == NULL)
        return 0;
    if (!segment->run) {
        *mask   = segment->hold_mask;
        *hold   = 0;
        *change = segment->to;
        return 1;
    }

    memset(&list, 0, sizeof list);
    list.count = segment->bank->gate[port].last_entry + 1;
    for (i = 0; i < list.count; i++) {
        list.mask[i]     = (uint8_t)segment->bank->list[port][i].mask;
        list.interval[i] = segment->bank->list[port][i].interval;
    }
    list.base  = segment->cycle_start;
    list.cycle = segment->cycle_time;
    entry      = gate_entry_at(&list, time, &next);
    *mask      = entry < 0 ? 0xFFu : list.mask[entry];
    *hold      = entry < 0 ? 0 : segment->bank->list[port][entry].hold;
    *change    = next < segment->to ? next : segment->to;

    if (s > 0 && !segments[s - 1].run) {
        uint64_t fetched = segments[s - 1].from + (uint64_t)fetch_ns(select);
        if (fetched > segment->from)
            free_until = fetched;
        if (segment->cycle_start < segment->from && segment->cycle_time != 0) {
            uint64_t entries = ((segment->from - segment->cycle_start) / segment->cycle_time + 1) *
                               list.count;
            uint64_t caught  = segment->from + (uint64_t)((double)(entries + 1) * fetch_ns(select));
            if (caught > free_until)
                free_until = caught;
        }
    }
    if (time < free_until) {
        *hold = -1;
        if (*change > free_until)
            *change = free_until;
    }
    return 1;
}

/* After a cycle with the valid bit low the engine starts again from idle
 * and steps through every entry since the base time */
static int restarting(const cht_select_t *select, const segment_t *segments, unsigned count,
                      unsigned port, uint64_t cycle)
{
    uint64_t         invalid = select->history_invalid[cycle % HISTORY];
    uint64_t         sync    = select->history_sync[cycle % HISTORY];
    const segment_t *segment = NULL;
    uint64_t         entries = 0;
    uint64_t         cycles;
    unsigned         s;

    if (invalid == NO_CYCLE || invalid >= cycle)
        return 0;
    for (s = 0; s < count; s++)
        if (sync >= segments[s].from && sync < segments[s].to)
            segment = &segments[s];
    if (segment == NULL || !segment->run)
        return 0;
    if (segment->cycle_time != 0 && sync > segment->bank->gate[port].base_time)
        entries = ((sync - segment->bank->gate[port].base_time) / segment->cycle_time + 1) *
                  (segment->bank->gate[port].last_entry + 1);
    cycles = (entries + 2) * (2 * select->build.ports + 6) + 16;
    return cycle - invalid <= cycles;
}

/* hold_request of cycle c shows the entry that synchronized time of cycle
 * c - 7 reached (section 13.5). The latency of the valid bit is not stated,
 * so a cycle whose views c - 7 and c - 6 differ in it is judged from both. */
int cht_select_hold_level(const cht_select_t *select, unsigned port, uint64_t cycle)
{
    segment_t segments[2][SEGMENTS_MAX];
    unsigned  count[2];
    int       result = 2;
    uint64_t  view;
    uint64_t  view_last;
    int       late;

    if (port >= select->build.ports || cycle < 7 || !history_has(select, cycle - 7) ||
        !history_has(select, cycle - 6))
        return CHT_HOLD_UNKNOWN;
    for (late = 0; late < 2; late++)
        count[late] = timeline(select, port, late, segments[late]);

    view_last = cycle - 7;
    if (select->history_valid[(cycle - 7) % HISTORY] !=
        select->history_valid[(cycle - 6) % HISTORY])
        view_last = cycle - 6;
    for (view = cycle - 7; view <= view_last; view++) {
        unsigned index = (unsigned)(view % HISTORY);

        for (late = 0; late < 2; late++) {
            unsigned mask;
            int      level = 0;
            uint64_t change;

            if (select->history_valid[index]) {
                if (!piece_at(select, segments[late], count[late], port,
                              select->history_sync[index], &mask, &level, &change))
                    return CHT_HOLD_UNKNOWN;
                if (restarting(select, segments[late], count[late], port, view))
                    level = -1;
            }
            if (level < 0)
                return CHT_HOLD_EITHER;
            if (result == 2)
                result = level;
            else if (result != level)
                return CHT_HOLD_EITHER;
        }
    }
    return result;
}

/* ==========================================================================
 * Gate windows of preemptable frames
 * ========================================================================== */

static int span_order(const void *a, const void *b)
{
    const span_t *left  = (const span_t *)a;
    const span_t *right = (const span_t *)b;

    return left->first < right->first ? -1 : left->first > right->first ? 1 : 0;
}

static void pause_add(span_t *spans, unsigned *count, uint64_t first, uint64_t last,
                      uint64_t from, uint64_t to)
{
    if (last <= from || first >= to || *count == PAUSES_MAX)
        return;
    spans[*count].first = first < from ? from : first;
    spans[*count].last  = last > to ? to : last;
    (*count)++;
}

/* Time from `from` to `to` during which the preemptable channel of the port
 * was paused: express frames on the wire with the mCRC and gap before them
 * (20 bytes) and the gap, continuation preamble and a margin after them (44
 * bytes), hold levels of the gate timelines, 1 or either, until the MAC has
 * seen the release and sent a preamble (10 cycles and 8 bytes), and
 * hold_request levels seen high */
static uint64_t paused_time(const cht_select_t *select, unsigned port,
                            const segment_t segments[2][SEGMENTS_MAX], const unsigned count[2],
                            uint64_t from, uint64_t to)
{
    static span_t      spans[PAUSES_MAX];
    unsigned           used  = 0;
    const port_gate_t *gate  = &select->swaps[select->swap_count - 1].contents.gate[port];
    uint64_t           head  = (uint64_t)(20.0 * gate->ns_per_byte / 65536.0) + 1;
    uint64_t           tail  = (uint64_t)(44.0 * gate->ns_per_byte / 65536.0) + 1;
    uint64_t           lag   = (uint64_t)(10.0 * select->ns_per_cycle +
                                           8.0 * gate->ns_per_byte / 65536.0) + 16;
    uint64_t           total = 0;
    uint64_t           end   = 0;
    unsigned           i;
    int                late;

    if (to <= from)
        return 0;
    for (i = 0; i < EXPRESS_SPANS; i++) {
        const span_t *span = &select->express[port][i];
        if (span->last != 0)
            pause_add(spans, &used, span->first > head ? span->first - head : 0,
                      span->last + tail, from, to);
    }

    for (late = 0; late < 2; late++) {
        uint64_t time  = from > lag ? from - lag : 0;
        unsigned steps = 0;

        while (time < to && steps++ < STEPS_MAX) {
            unsigned mask;
            int      hold;
            uint64_t change;

            if (!piece_at(select, segments[late], count[late], port, time, &mask, &hold, &change))
                break;
            if (hold != 0)
                pause_add(spans, &used, time, change == UINT64_MAX ? to : change + lag, from, to);
            if (change <= time)
                break;
            time = change;
        }
    }

    if (select->history_count) {
        uint64_t cycle = select->history_cycle;
        uint64_t stop  = cycle >= HISTORY ? cycle - HISTORY + 1 : 0;
        uint64_t step  = (uint64_t)select->ns_per_cycle + 1;

        for (; cycle + 1 > stop + 1; cycle--) {
            uint32_t levels;
            uint64_t sync;

            if (!history_has(select, cycle) || !cht_select_hold_observed(select, cycle, &levels))
                continue;
            sync = select->history_sync[cycle % HISTORY];
            if (sync + step < from)
                break;
            if ((levels >> port) & 1u)
                pause_add(spans, &used, sync, sync + step, from, to);
        }
    }

    qsort(spans, used, sizeof spans[0], span_order);
    for (i = 0; i < used; i++) {
        uint64_t first = spans[i].first > end ? spans[i].first : end;
        if (spans[i].last > first)
            total += spans[i].last - first;
        if (spans[i].last > end)
            end = spans[i].last;
    }
    return total;
}

#define FIT_PASSED   1
#define FIT_REFUSED  0
#define FIT_NO_OPEN  2
#define FIT_GAVE_UP  3

/* A preemptable frame passes when an open window of its class that opened
 * by its first beat closes no earlier than its last beat less the time its
 * channel was paused since the window opened, or since the earliest
 * selection when that is later */
static int preempt_fits(const cht_select_t *select, unsigned port, unsigned traffic_class,
                        const segment_t segments[2][SEGMENTS_MAX], const unsigned count[2],
                        int late, uint64_t earliest, uint64_t first, uint64_t last,
                        uint64_t *seen_end, uint64_t *seen_close)
{
    uint64_t time      = earliest;
    uint64_t open_from = UINT64_MAX;
    unsigned steps     = 0;
    int      judged    = 0;

    if (first > LOOKBACK_NS && time < first - LOOKBACK_NS)
        time = first - LOOKBACK_NS;
    while (steps++ < STEPS_MAX) {
        unsigned mask;
        int      hold;
        uint64_t change;
        int      more = time != UINT64_MAX &&
                   piece_at(select, segments[late], count[late], port, time, &mask, &hold,
                            &change);
        int      open = more && ((mask >> traffic_class) & 1u);

        if (open && open_from == UINT64_MAX && time <= first)
            open_from = time;

        /* A window still open after the last beat closes after the frame
         * whatever its pauses. Without this a list that keeps the class
         * open in every entry would be walked to the step limit. */
        if (open && open_from != UINT64_MAX && (change == UINT64_MAX || change > last))
            return FIT_PASSED;
        if (!open && open_from != UINT64_MAX) {
            uint64_t close = more ? time : UINT64_MAX;
            uint64_t from  = open_from > earliest ? open_from : earliest;
            uint64_t pause = paused_time(select, port, segments, count, from, last);
            uint64_t end   = last - (pause < last ? pause : last);

            if (close > earliest && end <= close)
                return FIT_PASSED;
            *seen_end   = end;
            *seen_close = close;
            open_from   = UINT64_MAX;
            judged      = 1;
        }
        if (!more || (time > first && open_from == UINT64_MAX))
            return judged ? FIT_REFUSED : FIT_NO_OPEN;
        time = change <= time ? UINT64_MAX : change;
    }
    return FIT_GAVE_UP;
}

static uint64_t sync_of_cycle(const cht_select_t *select, uint64_t cycle)
{
    if (history_has(select, cycle))
        return select->history_sync[cycle % HISTORY];
    return sync_at(select, cycle);
}

static int gate_preempt(cht_select_t *select, unsigned port, const mac_item_t *item,
                        uint64_t first, uint64_t last, char *text, unsigned size)
{
    segment_t segments[2][SEGMENTS_MAX];
    unsigned  count[2];
    uint64_t  earliest = 0;
    uint64_t  seen_end = 0;
    uint64_t  seen_close = 0;
    uint64_t  exempt = exempt_time(select, port);
    int       fit[2];
    int       late;

    /* A step of synchronized time between the selection and the frame
     * leaves the selection's time unusable, and then only the windows
     * bound the pauses */
    if (item->select_first != 0) {
        earliest = sync_of_cycle(select, item->select_first);
        earliest = earliest > 1000 ? earliest - 1000 : 0;
        if (earliest > first)
            earliest = 0;
    }
    for (late = 0; late < 2; late++) {
        count[late] = timeline(select, port, late, segments[late]);
        if (near_list_start(segments[late], count[late], first, last, exempt))
            return -1;
    }
    for (late = 0; late < 2; late++) {
        fit[late] = preempt_fits(select, port, item->traffic_class, segments, count, late,
                                 earliest, first, last, &seen_end, &seen_close);
        if (fit[late] == FIT_PASSED)
            return 0;
    }

    if (fit[0] == FIT_GAVE_UP || fit[1] == FIT_GAVE_UP) {
        snprintf(text, size, "port %u class %u preemptable frame of %u bytes on the wire from "
                 "%llu to %llu ns: gate check stopped after %u entries without a verdict",
                 port, item->traffic_class, item->length, (unsigned long long)first,
                 (unsigned long long)last, STEPS_MAX);
        return 1;
    }
    if (fit[0] == FIT_NO_OPEN && fit[1] == FIT_NO_OPEN) {
        snprintf(text, size, "port %u class %u preemptable frame of %u bytes on the wire from "
                 "%llu to %llu ns, no window of its class open at its first beat", port,
                 item->traffic_class, item->length, (unsigned long long)first,
                 (unsigned long long)last);
        return 1;
    }
    snprintf(text, size, "port %u class %u preemptable frame of %u bytes on the wire from %llu "
             "to %llu ns, %llu ns without its pauses, after the close at %llu ns of every window "
             "open by its first beat", port, item->traffic_class, item->length,
             (unsigned long long)first, (unsigned long long)last, (unsigned long long)seen_end,
             (unsigned long long)seen_close);
    return 1;
}

int cht_select_gate_frame_channel(cht_select_t *select, unsigned port, unsigned channel,
                                  uint64_t first, uint64_t last, char *text, unsigned size)
{
    mac_item_t item;

    text[0] = 0;
    if (!pop_item(select, port, channel, &item)) {
        snprintf(text, size, "port %u channel %u: gate check without a frame seen by the model",
                 port, channel);
        return 1;
    }
    if (channel == CHT_CHANNEL_EXPRESS) {
        span_t *span = &select->express[port][select->express_next[port]];
        span->first  = first;
        span->last   = last;
        select->express_next[port] = (select->express_next[port] + 1) % EXPRESS_SPANS;
        return gate_express(select, port, &item, first, last, text, size);
    }
    return gate_preempt(select, port, &item, first, last, text, size);
}

/* ==========================================================================
 * Bank contents and gate view of a selection
 * ========================================================================== */

unsigned cht_select_swap_total(const cht_select_t *select)
{
    return select->swap_count;
}

/* Swap writes since the last reset, kept or not */
unsigned cht_select_swap_writes(const cht_select_t *select)
{
    return select->swap_writes;
}

/* Most swap writes after one reset */
unsigned cht_select_swap_most(const cht_select_t *select)
{
    return select->swap_most;
}

/* Shaper entry of the bank that swap number swap made active, 0 for none */
int cht_select_bank_shaper(const cht_select_t *select, unsigned swap, unsigned port,
                           unsigned traffic_class, unsigned *algorithm, uint32_t *idle_slope,
                           unsigned *hi_credit, unsigned *lo_credit)
{
    const shaper_entry_t *entry;

    if (swap >= select->swap_count || port >= select->build.ports ||
        traffic_class >= CHT_NUM_TC)
        return 0;
    entry       = &select->swaps[swap].contents.shaper[port * CHT_NUM_TC + traffic_class];
    *algorithm  = entry->algorithm;
    *idle_slope = entry->idle_slope;
    *hi_credit  = entry->hi_credit;
    *lo_credit  = entry->lo_credit;
    return 1;
}

int cht_select_bank_timing(const cht_select_t *select, unsigned swap, unsigned port,
                           unsigned *lead, uint32_t *ns_per_byte)
{
    const port_gate_t *gate;

    if (swap >= select->swap_count || port >= select->build.ports)
        return 0;
    gate         = &select->swaps[swap].contents.gate[port];
    *lead        = gate->lead;
    *ns_per_byte = gate->ns_per_byte;
    return 1;
}

/* Gate verdict of one timeline, with every swap at its earliest or latest
 * time. The list entry must stay the same over the whole window, and a list
 * whose start time had passed is still catching up for one fetch of 2P + 6
 * cycles (3 ns each, rounded up) per entry already past. */
static int gate_verdict_once(const cht_select_t *select, unsigned port, unsigned traffic_class,
                             uint64_t s_view, uint64_t slack, double free_high, unsigned wire_low,
                             unsigned wire_high, int late)
{
    segment_t          segments[SEGMENTS_MAX];
    unsigned           count = timeline(select, port, late, segments);
    uint64_t           first = s_view > slack ? s_view - slack : 0;
    uint64_t           last  = s_view + slack;
    const segment_t   *segment = NULL;
    const port_gate_t *gate;
    uint64_t           end_first;
    uint64_t           end_last;
    uint64_t           close_high;
    unsigned           mask;
    int                catching = 0;
    double             start_high;
    double             start_low;
    double             remaining;
    double             budget_low;
    double             budget_high;
    unsigned           s;

    for (s = 0; s < count; s++)
        if (segments[s].from <= first && last < segments[s].to)
            segment = &segments[s];
    if (segment == NULL)
        return -1;
    if (!segment->run)
        return (segment->hold_mask >> traffic_class) & 1u;

    gate = &segment->bank->gate[port];
    if (segment->cycle_start < segment->from && segment->cycle_time != 0) {
        uint64_t entries = ((segment->from - segment->cycle_start) / segment->cycle_time + 1) *
                           (gate->last_entry + 1);
        uint64_t catchup = entries * (2 * select->build.ports + 6) * 3 + 1000;
        if (first < segment->from + catchup)
            catching = 1;
    }

    mask = segment_mask(segment, port, first, &end_first);
    if (segment_mask(segment, port, last, &end_last) != mask || end_first != end_last)
        return -1;
    if (!((mask >> traffic_class) & 1u))
        return 0;
    if (catching)
        return -1;

    /* Budget from the latest start time and the current entry's end */
    start_high = free_high > (double)last + gate->lead ? free_high : (double)last + gate->lead;
    remaining  = (double)end_last - ceil(start_high);
    remaining  = remaining < 0.0 ? 0.0 : remaining > 65535.0 ? 65535.0 : remaining;
    budget_low = floor(remaining * gate->bytes_per_ns / 4096.0);
    if (budget_low > 65535.0)
        budget_low = 65535.0;
    if ((double)wire_high <= budget_low)
        return 2;

    /* Budget from the earliest start time and the latest close time */
    close_high = UINT64_MAX;
    if (end_last < segment->to) {
        uint64_t next_end;
        unsigned next_mask = segment_mask(segment, port, end_last, &next_end);
        close_high         = (next_mask >> traffic_class) & 1u ? next_end : end_last;
    }
    start_low   = (double)first + gate->lead;
    remaining   = close_high == UINT64_MAX ? 65535.0 : (double)close_high - floor(start_low);
    remaining   = remaining < 0.0 ? 0.0 : remaining > 65535.0 ? 65535.0 : remaining;
    budget_high = floor(remaining * gate->bytes_per_ns / 4096.0);
    if (budget_high > 65535.0)
        budget_high = 65535.0;
    if ((double)wire_low > budget_high)
        return 0;
    return -1;
}

/* Whether the gate of a class admits its head in a selection whose gate
 * view has synchronized time s_view, known to within slack: 1 admitted
 * through the hold mask, 2 admitted by a running list (which also needs
 * the head in the cycle before), 0 not admitted and -1 when the two
 * timelines differ or the answer lies within what the testbench cannot
 * see. free_high bounds the port's G(p), and the head's wire length lies from
 * wire_low to wire_high. */
int cht_select_gate_verdict(const cht_select_t *select, unsigned port, unsigned traffic_class,
                            uint64_t s_view, uint64_t slack, double free_high, unsigned wire_low,
                            unsigned wire_high)
{
    int early;
    int late;

    if (port >= select->build.ports || traffic_class >= CHT_NUM_TC)
        return -1;
    early = gate_verdict_once(select, port, traffic_class, s_view, slack, free_high, wire_low,
                              wire_high, 0);
    late  = gate_verdict_once(select, port, traffic_class, s_view, slack, free_high, wire_low,
                              wire_high, 1);
    return early == late ? early : -1;
}

/* ==========================================================================
 * Expected shares of the active bank
 * ========================================================================== */

/* Shares of the port rate for the classes in the backlogged mask, with the
 * rate in bytes per tick from ticks_per_byte (Q8.16) */
double cht_select_expected_share(const cht_select_t *select, unsigned port,
                                 unsigned traffic_class, unsigned backlogged,
                                 uint32_t ticks_per_byte)
{
    const bank_t    *bank = &select->swaps[select->swap_count - 1].contents;
    cht_port_sched_t sched;
    double           offered[CHT_NUM_TC];
    double           share[CHT_NUM_TC];
    double           rate = 65536.0 / (double)ticks_per_byte;
    unsigned         tc;

    for (tc = 0; tc < CHT_NUM_TC; tc++) {
        const shaper_entry_t *entry = &bank->shaper[port * CHT_NUM_TC + tc];
        sched.kind[tc]    = entry->algorithm == 1 ? CHT_KIND_CBS
                            : entry->algorithm == 2 ? CHT_KIND_DRR
                                                    : CHT_KIND_STRICT;
        sched.idle[tc]    = entry->idle_slope / 65536.0 / rate;
        sched.quantum[tc] = entry->quantum;
        offered[tc]       = (backlogged >> tc) & 1u ? 1.0 : 0.0;
    }
    cht_select_fluid_shares(&sched, offered, share);
    return share[traffic_class];
}

/* Idle slope in bytes per tick and hi_credit of the active bank */
void cht_select_shaper(const cht_select_t *select, unsigned port, unsigned traffic_class,
                       unsigned *algorithm, double *idle, unsigned *hi_credit,
                       unsigned *quantum)
{
    const bank_t         *bank  = &select->swaps[select->swap_count - 1].contents;
    const shaper_entry_t *entry = &bank->shaper[port * CHT_NUM_TC + traffic_class];

    *algorithm = entry->algorithm;
    *idle      = entry->idle_slope / 65536.0;
    *hi_credit = entry->hi_credit;
    *quantum   = entry->quantum;
}

/* ==========================================================================
 * DPI-C entry points
 * ========================================================================== */


#ifdef __cplusplus
extern "C" {
#endif

#define SELECT(handle) cht_model_select((cht_model_t *)(handle))

static char gate_text[256];

void cht_dpi_select_clock(void *model, uint64_t cycle, uint64_t sync_time)
{
    cht_select_clock(SELECT(model), cycle, sync_time);
}

int cht_dpi_gate_frame(void *model, unsigned port, uint64_t first, uint64_t last)
{
    return cht_select_gate_frame(SELECT(model), port, first, last, gate_text, sizeof gate_text);
}

const char *cht_dpi_gate_text(void)
{
    return gate_text;
}

int cht_dpi_gate_frame_channel(void *model, unsigned port, unsigned channel, uint64_t first,
                               uint64_t last)
{
    return cht_model_gate_frame((cht_model_t *)model, port, channel, first, last, gate_text,
                                sizeof gate_text);
}

void cht_dpi_select_mac_frame(void *model, unsigned port, unsigned traffic_class,
                              unsigned length)
{
    cht_select_mac_frame(SELECT(model), port, traffic_class, length);
}

uint64_t cht_dpi_new_cycle_start(void *model, unsigned port, int late)
{
    return cht_select_new_cycle_start(SELECT(model), port, late);
}

double cht_dpi_expected_share(void *model, unsigned port, unsigned traffic_class,
                              unsigned backlogged, unsigned ticks_per_byte)
{
    return cht_select_expected_share(SELECT(model), port, traffic_class, backlogged,
                                     ticks_per_byte);
}

void cht_dpi_shaper(void *model, unsigned port, unsigned traffic_class, int *algorithm,
                    double *idle, int *hi_credit, int *quantum)
{
    unsigned kind;
    unsigned hi;
    unsigned q;

    cht_select_shaper(SELECT(model), port, traffic_class, &kind, idle, &hi, &q);
    *algorithm = (int)kind;
    *hi_credit = (int)hi;
    *quantum   = (int)q;
}

unsigned cht_dpi_stats_expect(void *model, unsigned table, unsigned index, unsigned word,
                              int *known)
{
    cht_model_settle((cht_model_t *)model);
    return cht_stats_expect(SELECT(model), table, index, word, known);
}

unsigned cht_dpi_stats_mask(void *model, unsigned table, unsigned word)
{
    return cht_stats_mask(SELECT(model), table, word);
}

/* Index number k of the entries the traffic touched, or all ones past the end */
unsigned cht_dpi_stats_used(void *model, unsigned table, unsigned k)
{
    static unsigned indexes[4096];
    unsigned        count;

    cht_model_settle((cht_model_t *)model);
    count = cht_stats_used(SELECT(model), table, indexes, 4096);

    return k < count ? indexes[k] : 0xFFFFFFFFu;
}

/* Bank contents and gate view for the strict-priority check */

unsigned cht_dpi_swap_total(void *model)
{
    return cht_select_swap_total(SELECT(model));
}

int cht_dpi_bank_shaper(void *model, unsigned swap, unsigned port, unsigned traffic_class,
                        unsigned *algorithm, unsigned *idle_slope, unsigned *hi_credit,
                        unsigned *lo_credit)
{
    uint32_t slope = 0;
    int      found = cht_select_bank_shaper(SELECT(model), swap, port, traffic_class, algorithm,
                                            &slope, hi_credit, lo_credit);

    *idle_slope = slope;
    return found;
}

int cht_dpi_bank_timing(void *model, unsigned swap, unsigned port, unsigned *lead,
                        unsigned *ns_per_byte)
{
    uint32_t rate  = 0;
    int      found = cht_select_bank_timing(SELECT(model), swap, port, lead, &rate);

    *ns_per_byte = rate;
    return found;
}

int cht_dpi_gate_verdict(void *model, unsigned port, unsigned traffic_class, uint64_t s_view,
                         uint64_t slack, double free_high, unsigned wire_low, unsigned wire_high)
{
    return cht_select_gate_verdict(SELECT(model), port, traffic_class, s_view, slack, free_high,
                                   wire_low, wire_high);
}

/* Pure functions for the self-test */

double cht_dpi_cbs_credit_after(double credit, double idle, double waiting, double sending)
{
    return cht_cbs_credit_after(credit, idle, waiting, sending);
}

static void gate_list_from(cht_gate_list_t *list, const svOpenArrayHandle masks,
                           const svOpenArrayHandle intervals, unsigned count, uint64_t base,
                           uint64_t cycle)
{
    unsigned i;

    memset(list, 0, sizeof *list);
    list->count = count < CHT_GATE_ENTRIES_MAX ? count : CHT_GATE_ENTRIES_MAX;
    for (i = 0; i < list->count; i++) {
        list->mask[i]     = (uint8_t)*(const unsigned *)svGetArrElemPtr1(masks, svLow(masks, 1) + (int)i);
        list->interval[i] =
            *(const uint64_t *)svGetArrElemPtr1(intervals, svLow(intervals, 1) + (int)i);
    }
    list->base  = base;
    list->cycle = cycle;
}

unsigned cht_dpi_gate_mask_at(const svOpenArrayHandle masks, const svOpenArrayHandle intervals,
                              unsigned count, uint64_t base, uint64_t cycle, uint64_t time,
                              uint64_t *next_change)
{
    cht_gate_list_t list;

    gate_list_from(&list, masks, intervals, count, base, cycle);
    return cht_gate_mask_at(&list, time, next_change);
}

int cht_dpi_gate_span_open(const svOpenArrayHandle masks, const svOpenArrayHandle intervals,
                           unsigned count, uint64_t base, uint64_t cycle, unsigned traffic_class,
                           uint64_t first, uint64_t last)
{
    cht_gate_list_t list;

    gate_list_from(&list, masks, intervals, count, base, cycle);
    return cht_gate_span_open(&list, traffic_class, first, last);
}

/* Bytes of one class from the port run, or its fluid share for a horizon
 * of 0, with kind, idle (parts per million of the port rate), quantum and
 * wire length given per class */
double cht_dpi_port_run(const svOpenArrayHandle kind, const svOpenArrayHandle idle,
                        const svOpenArrayHandle quantum, const svOpenArrayHandle wire,
                        unsigned backlogged, double horizon, unsigned traffic_class)
{
    cht_port_sched_t sched;
    unsigned         wire_length[CHT_NUM_TC];
    int              busy[CHT_NUM_TC];
    double           result[CHT_NUM_TC];
    double           offered[CHT_NUM_TC];
    unsigned         tc;

    for (tc = 0; tc < CHT_NUM_TC; tc++) {
        sched.kind[tc]    = *(const unsigned *)svGetArrElemPtr1(kind, svLow(kind, 1) + (int)tc);
        sched.idle[tc] =
            *(const unsigned *)svGetArrElemPtr1(idle, svLow(idle, 1) + (int)tc) / 1.0e6;
        sched.quantum[tc] =
            *(const unsigned *)svGetArrElemPtr1(quantum, svLow(quantum, 1) + (int)tc);
        wire_length[tc] = *(const unsigned *)svGetArrElemPtr1(wire, svLow(wire, 1) + (int)tc);
        busy[tc]        = (backlogged >> tc) & 1u;
        offered[tc]     = busy[tc] ? 1.0 : 0.0;
    }
    if (horizon > 0.0)
        cht_select_port_run(&sched, wire_length, busy, horizon, result);
    else
        cht_select_fluid_shares(&sched, offered, result);
    return result[traffic_class % CHT_NUM_TC];
}

#ifdef __cplusplus
}
#endif

/* ==========================================================================
 * Start time, budget and projection
 * ========================================================================== */

static uint32_t later_of(uint32_t a, uint32_t b)
{
    return (int32_t)(a - b) >= 0 ? a : b;
}

static uint32_t earlier_of(uint32_t a, uint32_t b)
{
    return (int32_t)(a - b) <= 0 ? a : b;
}

uint32_t cht_start_time(unsigned channel, uint32_t s, uint32_t lead, uint32_t holdover,
                        uint32_t g_express, uint32_t g_all)
{
    uint32_t ready = s + lead;

    if (channel == CHT_CHANNEL_PREEMPT)
        return later_of(g_all, ready);
    return later_of(later_of(g_express, ready), earlier_of(g_all, ready + holdover));
}

uint32_t cht_gate_budget(uint32_t start, uint32_t close, uint32_t bytes_per_ns)
{
    uint32_t remaining = close - start;
    uint64_t budget;

    if (remaining & 0x80000000u)
        remaining = 0;
    else if (remaining > 65535u)
        remaining = 65535u;
    budget = ((uint64_t)remaining * bytes_per_ns) >> 12;
    return budget > 65535u ? 65535u : (uint32_t)budget;
}

uint64_t cht_projected_end(uint32_t start, uint32_t wire, uint32_t ns_per_byte)
{
    return ((uint64_t)start << 16) + (uint64_t)wire * ns_per_byte;
}

#define PROJECTION_MASK ((UINT64_C(1) << 48) - 1u)

static uint32_t projection_ceil(uint64_t x)
{
    return (uint32_t)(x >> 16) + ((x & 0xFFFFu) != 0);
}

uint64_t cht_projection_step(uint64_t x, uint32_t s_before, uint32_t s, int held, int update,
                             uint32_t start, uint64_t duration)
{
    if (update) {
        uint64_t base = (int32_t)(start - projection_ceil(x)) <= 0 ? x : (uint64_t)start << 16;
        return (base + duration) & PROJECTION_MASK;
    }
    if (held)
        return (x + ((uint64_t)(uint32_t)(s - s_before) << 16)) & PROJECTION_MASK;
    if ((uint32_t)(projection_ceil(x) - s) >= 0x40000000u)
        return (uint64_t)s << 16;
    return x;
}

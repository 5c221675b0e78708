/* =============================================================================
 * cht_model_time_base.c : prescaler and local time checker
 * ========================================================================== */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "cht_model.h"
#include "cht_model_int.h"

/* Cycles from a scheduled tick to local time, 2 + L with L = 64 */
#define TICK_DELAY 66u

/* Steps are judged this many cycles behind the newest sample, so that a
 * PRESCALE write reported at the end of its transfer is known before any
 * cycle of its window is judged */
#define JUDGE_LAG 256u

/* One prescaler state that the samples so far allow: the count g, the number
 * of writes already in force, and for each of them the cycles in which it can
 * have taken effect */
typedef struct {
    unsigned count;
    unsigned applied;
    uint64_t first[CHT_PRESCALE_WRITES];
    uint64_t last[CHT_PRESCALE_WRITES];
} state_t;

typedef struct {
    unsigned value;
    uint64_t first;
    uint64_t last;
} write_t;

struct cht_time_base {
    int      started;
    int      active;
    unsigned period;
    write_t  writes[CHT_PRESCALE_WRITES];
    unsigned write_count;

    /* Scheduled ticks seen on local time, by scheduling cycle */
    uint8_t *ticks;
    uint64_t ticks_base;
    size_t   tick_count;
    size_t   tick_capacity;
    size_t   judged;

    uint64_t last_cycle;
    uint32_t last_now;
    int      sampled;

    state_t *states;
    state_t *next;
    size_t   state_count;
    size_t   state_capacity;

    uint64_t steps;
    char     text[400];
};

/* ==========================================================================
 * States
 * ========================================================================== */

static void reserve(cht_time_base_t *base, size_t count)
{
    if (count <= base->state_capacity)
        return;
    base->state_capacity = count + 64;
    base->states = (state_t *)realloc(base->states, base->state_capacity * sizeof(state_t));
    base->next   = (state_t *)realloc(base->next, base->state_capacity * sizeof(state_t));
}

/* A state reached on two paths keeps the union of their write cycles */
static void add_state(state_t *set, size_t *size, const state_t *state)
{
    size_t   i;
    unsigned k;

    for (i = 0; i < *size; i++) {
        if (set[i].count != state->count || set[i].applied != state->applied)
            continue;
        for (k = 0; k < state->applied; k++) {
            if (state->first[k] < set[i].first[k])
                set[i].first[k] = state->first[k];
            if (state->last[k] > set[i].last[k])
                set[i].last[k] = state->last[k];
        }
        return;
    }
    set[(*size)++] = *state;
}

static unsigned period_after(const cht_time_base_t *base, unsigned applied)
{
    unsigned value = applied ? base->writes[applied - 1].value : base->period;
    return value ? value : 1u;
}

/* One scheduling cycle s with the tick bit seen on local time */
static int step(cht_time_base_t *base, uint64_t s, int tick)
{
    size_t size = 0;
    size_t i;

    reserve(base, 2 * base->state_count + 2);
    for (i = 0; i < base->state_count; i++) {
        const state_t *state = &base->states[i];
        int            take;

        for (take = 0; take < 2; take++) {
            state_t        moved   = *state;
            const write_t *pending = state->applied < base->write_count
                                         ? &base->writes[state->applied]
                                         : NULL;
            unsigned       period;
            int            scheduled;

            if (take) {
                if (pending == NULL || s < pending->first || s > pending->last)
                    continue;
                moved.first[moved.applied] = s;
                moved.last[moved.applied]  = s;
                moved.applied++;
            } else if (pending != NULL && s >= pending->last) {
                continue;
            }
            period    = period_after(base, moved.applied);
            scheduled = moved.count + 1 >= period;
            if (scheduled != tick)
                continue;
            moved.count = scheduled ? 0 : moved.count + 1;
            add_state(base->next, &size, &moved);
        }
    }
    base->steps++;
    if (size == 0) {
        snprintf(base->text, sizeof base->text,
                 "local time shows %s tick scheduled in cycle %llu, which no prescaler state "
                 "allows (period %u before the first PRESCALE write, %u writes known)",
                 tick ? "a" : "no", (unsigned long long)s, base->period, base->write_count);
        base->active = 0;
        return 0;
    }
    {
        state_t *swap = base->states;
        base->states  = base->next;
        base->next    = swap;
    }
    base->state_count = size;
    return 1;
}

static int judge_upto(cht_time_base_t *base, uint64_t end)
{
    while (base->active && base->judged < base->tick_count &&
           base->ticks_base + base->judged < end) {
        uint64_t s = base->ticks_base + base->judged;
        if (!step(base, s, base->ticks[base->judged]))
            return 0;
        base->judged++;
    }
    return 1;
}

/* ==========================================================================
 * Interface
 * ========================================================================== */

cht_time_base_t *cht_time_base_create(void)
{
    return (cht_time_base_t *)calloc(1, sizeof(cht_time_base_t));
}

void cht_time_base_destroy(cht_time_base_t *base)
{
    if (base == NULL)
        return;
    free(base->ticks);
    free(base->states);
    free(base->next);
    free(base);
}

/* The phase of the prescaler is unknown at the start, so every count below
 * the period in force is a state */
void cht_time_base_start(cht_time_base_t *base, unsigned period)
{
    unsigned p = period ? period : 1u;
    unsigned g;

    base->started     = 1;
    base->active      = 1;
    base->period      = period;
    base->write_count = 0;
    base->tick_count  = 0;
    base->judged      = 0;
    base->sampled     = 0;
    base->steps       = 0;
    base->state_count = 0;
    base->text[0]     = '\0';
    reserve(base, p);
    for (g = 0; g < p; g++) {
        memset(&base->states[g], 0, sizeof(state_t));
        base->states[g].count = g;
    }
    base->state_count = p;
}

int cht_time_base_write(cht_time_base_t *base, unsigned value, uint64_t first, uint64_t last)
{
    if (!base->active)
        return 1;
    if (base->write_count == CHT_PRESCALE_WRITES) {
        snprintf(base->text, sizeof base->text, "more than %u PRESCALE writes in one check",
                 CHT_PRESCALE_WRITES);
        base->active = 0;
        return 0;
    }
    if (base->ticks_base + base->judged > first) {
        snprintf(base->text, sizeof base->text,
                 "PRESCALE write from cycle %llu reported after cycle %llu was judged",
                 (unsigned long long)first,
                 (unsigned long long)(base->ticks_base + base->judged));
        base->active = 0;
        return 0;
    }
    base->writes[base->write_count].value = value;
    base->writes[base->write_count].first = first;
    base->writes[base->write_count].last  = last;
    base->write_count++;
    return 1;
}

int cht_time_base_sample(cht_time_base_t *base, uint64_t cycle, uint32_t now)
{
    uint32_t delta;

    if (!base->active)
        return 1;
    if (!base->sampled) {
        base->sampled    = 1;
        base->last_cycle = cycle;
        base->last_now   = now;
        base->ticks_base = cycle + 1 >= TICK_DELAY ? cycle + 1 - TICK_DELAY : 0;
        return 1;
    }
    delta = now - base->last_now;
    if (cycle != base->last_cycle + 1 || delta > 1) {
        snprintf(base->text, sizeof base->text,
                 "local time %u in cycle %llu after %u in cycle %llu", now,
                 (unsigned long long)cycle, base->last_now,
                 (unsigned long long)base->last_cycle);
        base->active = 0;
        return 0;
    }
    base->last_cycle = cycle;
    base->last_now   = now;
    if (base->tick_count == base->tick_capacity) {
        base->tick_capacity = base->tick_capacity ? 2 * base->tick_capacity : 4096;
        base->ticks         = (uint8_t *)realloc(base->ticks, base->tick_capacity);
    }
    base->ticks[base->tick_count++] = (uint8_t)delta;
    return cycle < JUDGE_LAG + TICK_DELAY ? 1 : judge_upto(base, cycle - TICK_DELAY - JUDGE_LAG);
}

/* Every write must have taken effect inside its window, so the samples must
 * reach past the last window. A mismatch found earlier was reported then. */
int cht_time_base_stop(cht_time_base_t *base)
{
    uint64_t end;

    if (!base->started) {
        snprintf(base->text, sizeof base->text, "time base check stopped without a start");
        return 0;
    }
    if (!base->active)
        return 1;
    if (!judge_upto(base, UINT64_MAX))
        return 0;
    end = base->ticks_base + base->judged;
    base->active = 0;
    if (base->steps == 0) {
        snprintf(base->text, sizeof base->text, "time base check stopped before any cycle "
                 "was judged");
        return 0;
    }
    if (base->write_count != 0 && end <= base->writes[base->write_count - 1].last) {
        snprintf(base->text, sizeof base->text,
                 "local time sampled to scheduling cycle %llu only, before the end of the "
                 "last PRESCALE window in cycle %llu", (unsigned long long)end,
                 (unsigned long long)base->writes[base->write_count - 1].last);
        return 0;
    }
    return 1;
}

const char *cht_time_base_text(const cht_time_base_t *base)
{
    return base->text;
}

uint64_t cht_time_base_steps(const cht_time_base_t *base)
{
    return base->steps;
}

/* Cycles in which write k can have taken effect, over the states left */
int cht_time_base_applied(const cht_time_base_t *base, unsigned k, uint64_t *first,
                          uint64_t *last)
{
    size_t i;
    int    known = 0;

    *first = UINT64_MAX;
    *last  = 0;
    for (i = 0; i < base->state_count; i++) {
        const state_t *state = &base->states[i];
        if (k >= state->applied)
            continue;
        known = 1;
        if (state->first[k] < *first)
            *first = state->first[k];
        if (state->last[k] > *last)
            *last = state->last[k];
    }
    return known;
}

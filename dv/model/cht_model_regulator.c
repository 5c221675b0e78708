/* =============================================================================
 * cht_model_regulator.c : token-bucket regulators, group eligibility, dampers
 * ========================================================================== */

#include <stdlib.h>
#include <string.h>

#include "../../sw/cht_regs.h"
#include "cht_model_int.h"

/* ==========================================================================
 * Arithmetic
 * ========================================================================== */

#define TICKS_FRACTION_BITS 16
#define EXPIRY_AGE          0x40000000u
#define NONCONFORM_SLACK    2u

uint32_t cht_duration(uint32_t bytes, uint32_t ticks_per_byte)
{
    uint64_t product = (uint64_t)bytes * ticks_per_byte;

    return (uint32_t)((product + (1u << TICKS_FRACTION_BITS) - 1) >> TICKS_FRACTION_BITS);
}

static uint32_t add_saturating(uint32_t a, uint32_t b)
{
    return a + b < a ? 0xFFFFFFFFu : a + b;
}

/* Distance of a time from the arrival, as a signed number */
static int32_t distance(uint32_t time, uint32_t t5)
{
    return (int32_t)(time - t5);
}

int cht_damper_time(const cht_damper_in_t *in, uint32_t *t7)
{
    uint32_t age = add_saturating(add_saturating(in->tag_present ? in->tag_delay : 0,
                                                 in->link_delay),
                                  in->t5 - in->t3);

    if (age >= in->delta) {
        *t7 = in->t5;
        return 1;
    }
    *t7 = in->t5 + (in->delta - age);
    return 0;
}

unsigned cht_regulate(const cht_regulate_in_t *in, cht_regulate_state_t *state,
                      cht_regulate_out_t *out)
{
    uint32_t lrd = 0;
    uint32_t efd = 0;
    uint32_t set = 0;
    int32_t  u   = 0;
    int32_t  e;

    memset(out, 0, sizeof *out);
    out->t7 = in->t5;
    if (in->damped) {
        out->late = cht_damper_time(&in->damper, &out->t7);
        u         = distance(out->t7, in->t5);
    }
    e = u;
    if (in->regulated) {
        lrd = cht_duration(in->length, in->ticks_per_byte);
        efd = cht_duration(in->burst, in->ticks_per_byte);
        set = state->bet + lrd;
        /* The damper time alone decides when a damped frame leaves */
        if (!in->damped && distance(set, in->t5) > e)
            e = distance(set, in->t5);
    }
    if (distance(state->ge, in->t5) > e)
        e = distance(state->ge, in->t5);
    out->eligibility = in->t5 + (uint32_t)e;

    /* Checks in order, the first that holds discards the frame */
    if (in->damped && in->regulated && (int64_t)distance(set, in->t5) > (int64_t)u + NONCONFORM_SLACK)
        return out->reason = CHT_REASON_NONCONFORM;
    if (in->regulated && (int64_t)e > (int64_t)in->residence)
        return out->reason = CHT_REASON_RESIDENCE;

    state->ge = out->eligibility;
    if (in->regulated) {
        if (e < distance(state->bet + efd, in->t5))
            state->bet = set;
        else
            state->bet = out->eligibility - efd + lrd;
    }
    return out->reason = CHT_REASON_NONE;
}

/* ==========================================================================
 * Configuration tables
 * ========================================================================== */

/* One table entry value and the configuration version that wrote it */
typedef struct {
    unsigned version;
    uint32_t words[4];
} table_version_t;

typedef struct {
    table_version_t *items;
    unsigned         count;
    unsigned         capacity;
} table_history_t;

struct cht_regulators {
    unsigned         regulators;
    unsigned         shaper_queues;
    unsigned         ports;
    table_history_t *table[2][2];
    unsigned         entries[2];

    /* Stored times, each with the expiry generation that wrote it */
    uint32_t *bet;
    unsigned *bet_generation;
    uint32_t *ge;
    unsigned *ge_generation;
    unsigned  generation;

    uint64_t *late;
    uint64_t  nonconforming;
    uint64_t  residence;
};

enum { TABLE_REGULATOR = 0, TABLE_DAMPER = 1 };

static unsigned field(const uint32_t words[4], unsigned low, unsigned width)
{
    uint64_t pair = words[low / 32];

    if (low / 32 < 3)
        pair |= (uint64_t)words[low / 32 + 1] << 32;
    return (unsigned)((pair >> (low % 32)) & ((width >= 32 ? 0 : 1ull << width) - 1));
}

static void history_write(table_history_t *history, unsigned version, const uint32_t words[4])
{
    if (history->count == history->capacity) {
        history->capacity = history->capacity ? 2 * history->capacity : 2;
        history->items    = (table_version_t *)realloc(history->items,
                                                    history->capacity * sizeof history->items[0]);
    }
    history->items[history->count].version = version;
    memcpy(history->items[history->count].words, words, sizeof history->items[0].words);
    history->count++;
}

static void history_read(const table_history_t *history, unsigned version, uint32_t words[4])
{
    unsigned i = history->count;

    memset(words, 0, 4 * sizeof words[0]);
    while (i > 0) {
        i--;
        if (history->items[i].version <= version) {
            memcpy(words, history->items[i].words, 4 * sizeof words[0]);
            return;
        }
    }
}

cht_regulators_t *cht_regulators_create(const cht_build_t *build)
{
    cht_regulators_t *regs = (cht_regulators_t *)calloc(1, sizeof *regs);
    unsigned          b;

    regs->regulators    = build->streams;
    regs->ports         = build->ports;
    regs->shaper_queues = build->ports * build->ports * CHT_NUM_LC;
    regs->entries[TABLE_REGULATOR] = build->streams;
    regs->entries[TABLE_DAMPER]    = CHT_DAMPER_ENTRIES;
    for (b = 0; b < 2; b++) {
        regs->table[TABLE_REGULATOR][b] =
            (table_history_t *)calloc(regs->entries[TABLE_REGULATOR], sizeof(table_history_t));
        regs->table[TABLE_DAMPER][b] =
            (table_history_t *)calloc(regs->entries[TABLE_DAMPER], sizeof(table_history_t));
    }
    regs->bet            = (uint32_t *)calloc(regs->regulators, sizeof(uint32_t));
    regs->bet_generation = (unsigned *)calloc(regs->regulators, sizeof(unsigned));
    regs->ge             = (uint32_t *)calloc(regs->shaper_queues, sizeof(uint32_t));
    regs->ge_generation  = (unsigned *)calloc(regs->shaper_queues, sizeof(unsigned));
    regs->late           = (uint64_t *)calloc(regs->shaper_queues, sizeof(uint64_t));
    cht_regulators_reset(regs);
    return regs;
}

void cht_regulators_destroy(cht_regulators_t *regs)
{
    unsigned t;
    unsigned b;
    unsigned i;

    for (t = 0; t < 2; t++)
        for (b = 0; b < 2; b++) {
            for (i = 0; i < regs->entries[t]; i++)
                free(regs->table[t][b][i].items);
            free(regs->table[t][b]);
        }
    free(regs->bet);
    free(regs->bet_generation);
    free(regs->ge);
    free(regs->ge_generation);
    free(regs->late);
    free(regs);
}

/* Initialization writes now - 2^30 into every stored time, which the model
 * keeps as an older generation */
void cht_regulators_reset(cht_regulators_t *regs)
{
    unsigned t;
    unsigned b;
    unsigned i;

    for (t = 0; t < 2; t++)
        for (b = 0; b < 2; b++)
            for (i = 0; i < regs->entries[t]; i++)
                regs->table[t][b][i].count = 0;
    cht_regulators_time_load(regs);
    memset(regs->late, 0, regs->shaper_queues * sizeof(uint64_t));
    regs->nonconforming = 0;
    regs->residence     = 0;
}

void cht_regulators_time_load(cht_regulators_t *regs)
{
    regs->generation++;
}

void cht_regulators_table_write(cht_regulators_t *regs, unsigned table, unsigned bank,
                                unsigned index, unsigned version, const uint32_t words[4])
{
    unsigned t = table == CHT_TABLE_REGULATOR ? TABLE_REGULATOR : TABLE_DAMPER;

    if ((table != CHT_TABLE_REGULATOR && table != CHT_TABLE_DAMPER) || index >= regs->entries[t])
        return;
    history_write(&regs->table[t][bank & 1u][index], version, words);
}

int cht_regulators_table_read(const cht_regulators_t *regs, unsigned table, unsigned bank,
                              unsigned index, unsigned version, uint32_t words[4])
{
    unsigned t = table == CHT_TABLE_REGULATOR ? TABLE_REGULATOR : TABLE_DAMPER;

    memset(words, 0, 4 * sizeof words[0]);
    if (table != CHT_TABLE_REGULATOR && table != CHT_TABLE_DAMPER)
        return 0;
    if (index < regs->entries[t])
        history_read(&regs->table[t][bank & 1u][index], version, words);
    return 1;
}

void cht_regulator_entry(const cht_regulators_t *regs, unsigned bank, unsigned regulator,
                         unsigned version, cht_regulator_entry_t *entry)
{
    uint32_t words[4];

    cht_regulators_table_read(regs, CHT_TABLE_REGULATOR, bank, regulator, version, words);
    entry->ticks_per_byte = field(words, CHT_REGULATOR_TICKS_LOW, CHT_REGULATOR_TICKS_WIDTH);
    entry->burst          = field(words, CHT_REGULATOR_BURST_LOW, CHT_REGULATOR_BURST_WIDTH);
    entry->residence      = field(words, CHT_REGULATOR_RESIDENCE_LOW,
                                  CHT_REGULATOR_RESIDENCE_WIDTH);
}

uint32_t cht_damper_delta(const cht_regulators_t *regs, unsigned bank, unsigned port,
                          unsigned latency_class, unsigned version)
{
    uint32_t words[4];

    cht_regulators_table_read(regs, CHT_TABLE_DAMPER, bank,
                              CHT_DAMPER_DELTA_INDEX(port, latency_class), version, words);
    return field(words, CHT_DAMPER_VALUE_LOW, CHT_DAMPER_VALUE_WIDTH);
}

uint32_t cht_damper_link_delay(const cht_regulators_t *regs, unsigned bank, unsigned port,
                               unsigned version)
{
    uint32_t words[4];

    cht_regulators_table_read(regs, CHT_TABLE_DAMPER, bank, CHT_DAMPER_LINK_INDEX(port), version,
                              words);
    return field(words, CHT_DAMPER_VALUE_LOW, CHT_DAMPER_VALUE_WIDTH);
}

/* ==========================================================================
 * One shaped frame
 * ========================================================================== */

/* A stored time older than now - 2^30 reads as now - 2^30, and so does
 * every time written before the last time load or reset */
static uint32_t stored(uint32_t value, unsigned generation, unsigned current, uint32_t now)
{
    uint32_t floor = now - EXPIRY_AGE;

    if (generation != current || (int64_t)(int32_t)(value - now) < -(int64_t)EXPIRY_AGE)
        return floor;
    return value;
}

unsigned cht_regulators_frame(cht_regulators_t *regs, const cht_regulator_frame_t *frame,
                              uint32_t *eligibility, int *late)
{
    cht_regulate_in_t    in;
    cht_regulate_state_t state;
    cht_regulate_out_t   out;
    cht_regulator_entry_t entry;
    unsigned             reg = frame->regulator;
    unsigned             sq  = frame->shaper_queue;

    memset(&in, 0, sizeof in);
    memset(&entry, 0, sizeof entry);
    in.t5        = frame->t5;
    in.length    = frame->length;
    in.regulated = frame->regulator_valid && reg < regs->regulators;
    in.damped    = frame->damp;
    if (in.regulated) {
        cht_regulator_entry(regs, frame->bank, reg, frame->version, &entry);
        in.ticks_per_byte = entry.ticks_per_byte;
        in.burst          = entry.burst;
        in.residence      = entry.residence;
    }
    if (in.damped) {
        in.damper.tag_present = frame->tag_present;
        in.damper.tag_delay   = frame->tag_delay;
        in.damper.t3          = frame->t3;
        in.damper.t5          = frame->t5;
        in.damper.link_delay  = cht_damper_link_delay(regs, frame->bank, frame->ingress_port,
                                                      frame->version);
        in.damper.delta       = cht_damper_delta(regs, frame->bank, frame->egress_port,
                                                 frame->latency_class, frame->version);
    }

    state.bet = in.regulated ? stored(regs->bet[reg], regs->bet_generation[reg],
                                      regs->generation, frame->now)
                             : 0;
    state.ge  = stored(regs->ge[sq], regs->ge_generation[sq], regs->generation, frame->now);

    cht_regulate(&in, &state, &out);
    *eligibility = out.eligibility;
    *late        = out.late;
    if (out.late)
        regs->late[sq]++;
    if (out.reason == CHT_REASON_NONCONFORM)
        regs->nonconforming++;
    else if (out.reason == CHT_REASON_RESIDENCE)
        regs->residence++;
    if (out.reason != CHT_REASON_NONE)
        return out.reason;

    regs->ge[sq]            = state.ge;
    regs->ge_generation[sq] = regs->generation;
    if (in.regulated) {
        regs->bet[reg]            = state.bet;
        regs->bet_generation[reg] = regs->generation;
    }
    return CHT_REASON_NONE;
}

/* Stored time as the state table shows it, 0 in *known when it has expired
 * and its value depends on when the sweep last ran */
uint32_t cht_regulators_state(const cht_regulators_t *regs, int group, unsigned index, int *known)
{
    unsigned limit = group ? regs->shaper_queues : regs->regulators;

    *known = 0;
    if (index >= limit)
        return 0;
    if (group) {
        *known = regs->ge_generation[index] == regs->generation;
        return regs->ge[index];
    }
    *known = regs->bet_generation[index] == regs->generation;
    return regs->bet[index];
}

uint64_t cht_regulators_late(const cht_regulators_t *regs, unsigned shaper_queue)
{
    return shaper_queue < regs->shaper_queues ? regs->late[shaper_queue] : 0;
}

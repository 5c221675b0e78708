/* =============================================================================
 * cht_model_meter.c : profile meter rings, windows and verdicts
 * ========================================================================== */

#include <stdlib.h>
#include <string.h>

#include "cht_model_int.h"

/* ==========================================================================
 * Ring arithmetic
 * ========================================================================== */

#define GRANULE_SHIFT_MAX 25u
#define OFFSET_MAX        32u
#define PERIOD_SHIFT_MAX  5u
/* kS of a meter that no check or visit has touched since reset */
#define SHIFT_NONE        31u

static uint64_t sum_wrap(uint64_t value)
{
    return value & CHT_SUM_MASK;
}

static unsigned clamp(unsigned value, unsigned limit)
{
    return value > limit ? limit : value;
}

void cht_meter_state_clear(cht_meter_state_t *state)
{
    memset(state, 0, sizeof *state);
    state->shift = SHIFT_NONE;
}

static unsigned granule_shift(const cht_meter_cfg_t *cfg)
{
    return clamp(cfg->granule_shift, GRANULE_SHIFT_MAX);
}

/* R(i) of a ring brought current at granule e with L granules passed since
 * the last check: offsets 1 to L read as the running sum */
static uint64_t ring_value(const cht_meter_state_t *state, int64_t e, unsigned passed,
                           unsigned offset)
{
    if (offset == 0 || offset <= passed)
        return state->sum;
    return state->ring[(uint64_t)(e - (int64_t)offset) % CHT_METER_RING];
}

static void window_offsets(const cht_meter_cfg_t *cfg, unsigned w, int64_t e, unsigned *near,
                           unsigned *far)
{
    const cht_meter_window_t *window = &cfg->window[w];

    if (window->jumping) {
        *near = 0;
        *far  = (unsigned)((uint64_t)e & ((1u << clamp(window->period_shift, PERIOD_SHIFT_MAX)) -
                                          1u)) + 1u;
    } else {
        *near = clamp(window->near, OFFSET_MAX);
        *far  = clamp(window->far, OFFSET_MAX);
    }
}

/* Granule numbers are kept unwrapped. The sweeper of the specification keeps
 * the lag of the design from aliasing and changes no count, so the exact lag
 * is what the design must match. */
void cht_meter_evaluate(const cht_meter_cfg_t *cfg, const cht_meter_state_t *state, int64_t time,
                        unsigned length, cht_meter_result_t *result)
{
    unsigned k            = granule_shift(cfg);
    int64_t  g            = time >> k;
    uint64_t contribution = cfg->frames ? 1u : length;
    unsigned w;

    memset(result, 0, sizeof *result);
    if (state->shift != k) {
        result->granule = g;
        result->passed  = CHT_METER_RING;
    } else if (g <= state->granule) {
        result->granule = state->granule;
        result->passed  = 0;
    } else {
        result->granule = g;
        result->passed  = g - state->granule >= CHT_METER_RING ? CHT_METER_RING
                                                               : (unsigned)(g - state->granule);
    }
    for (w = 0; w < CHT_METER_WINDOWS; w++) {
        unsigned near;
        unsigned far;

        window_offsets(cfg, w, result->granule, &near, &far);
        result->count[w] = sum_wrap(ring_value(state, result->granule, result->passed, near) -
                                    ring_value(state, result->granule, result->passed, far));
        if (cfg->window[w].enable && result->count[w] + contribution > cfg->window[w].threshold)
            result->index |= 1u << w;
    }
    result->verdict  = cfg->admit[result->index] & 3u;
    if (result->verdict == 3u)
        result->verdict = CHT_VERDICT_DROP;
    result->next_key = (uint32_t)((uint64_t)(result->granule + 1) << k);
}

/* Every check brings the ring current and moves G, whatever its verdict */
void cht_meter_commit(const cht_meter_cfg_t *cfg, cht_meter_state_t *state,
                      const cht_meter_result_t *result, unsigned length)
{
    unsigned i;

    for (i = 1; i <= result->passed; i++)
        state->ring[(uint64_t)(result->granule - (int64_t)i) % CHT_METER_RING] = state->sum;
    state->granule = result->granule;
    state->shift   = granule_shift(cfg);
    if (result->verdict != CHT_VERDICT_DROP)
        state->sum = sum_wrap(state->sum + (cfg->frames ? 1u : length));
}

unsigned cht_meter_check(const cht_meter_cfg_t *cfg, cht_meter_state_t *state, int64_t time,
                         unsigned length, cht_meter_result_t *result)
{
    cht_meter_evaluate(cfg, state, time, length, result);
    cht_meter_commit(cfg, state, result, length);
    return result->verdict;
}

/* ==========================================================================
 * Configuration table
 * ========================================================================== */

typedef struct {
    unsigned version;
    uint32_t words[3][4];
} meter_entry_t;

typedef struct {
    meter_entry_t *items;
    unsigned       count;
    unsigned       capacity;
} meter_history_t;

struct cht_meter_tables {
    unsigned         meters;
    meter_history_t *bank[2];
};

cht_meter_tables_t *cht_meter_tables_create(unsigned meters)
{
    cht_meter_tables_t *tables = (cht_meter_tables_t *)calloc(1, sizeof *tables);

    tables->meters  = meters;
    tables->bank[0] = (meter_history_t *)calloc(meters, sizeof(meter_history_t));
    tables->bank[1] = (meter_history_t *)calloc(meters, sizeof(meter_history_t));
    return tables;
}

void cht_meter_tables_free(cht_meter_tables_t *tables)
{
    unsigned b;
    unsigned m;

    if (tables == NULL)
        return;
    for (b = 0; b < 2; b++) {
        for (m = 0; m < tables->meters; m++)
            free(tables->bank[b][m].items);
        free(tables->bank[b]);
    }
    free(tables);
}

void cht_meter_tables_reset(cht_meter_tables_t *tables)
{
    unsigned b;
    unsigned m;

    for (b = 0; b < 2; b++)
        for (m = 0; m < tables->meters; m++)
            tables->bank[b][m].count = 0;
}

static const meter_entry_t *entry_at(const cht_meter_tables_t *tables, unsigned bank,
                                     unsigned meter, unsigned version)
{
    const meter_history_t *history = &tables->bank[bank & 1][meter % tables->meters];
    unsigned               i       = history->count;

    while (i > 0) {
        i--;
        if (history->items[i].version <= version)
            return &history->items[i];
    }
    return NULL;
}

/* Bits of each index that hold fields, the rest read as 0 */
static void field_mask(unsigned part, uint32_t mask[4])
{
    static const uint32_t general[4] = {0xFFFFFFFFu, 0x0000001Fu, 0xFFFFFFFFu, 0};
    static const uint32_t windows[4] = {0xFFFFFFFFu, 0x1FFFFFFFu, 0xFFFFFFFFu, 0x1FFFFFFFu};
    unsigned              i;

    for (i = 0; i < 4; i++)
        mask[i] = part == 0 ? general[i] : part < 3 ? windows[i] : 0;
}

/* A table command on TBL_METER_CFG: a write opens a new entry version, a
 * read loads the window */
void cht_meter_table_command(cht_meter_tables_t *tables, unsigned bank, unsigned index,
                             int write, unsigned version, uint32_t data[4])
{
    unsigned             meter = index / 4;
    unsigned             part  = index % 4;
    uint32_t             mask[4];
    const meter_entry_t *last;
    meter_history_t     *history;
    meter_entry_t        entry;
    unsigned             i;

    field_mask(part, mask);
    if (meter >= tables->meters) {
        if (!write)
            memset(data, 0, 4 * sizeof data[0]);
        return;
    }
    last = entry_at(tables, bank, meter, version);
    if (!write) {
        for (i = 0; i < 4; i++)
            data[i] = part < 3 && last ? last->words[part][i] : 0;
        return;
    }
    if (part == 3)
        return;
    if (last)
        entry = *last;
    else
        memset(&entry, 0, sizeof entry);
    entry.version = version;
    for (i = 0; i < 4; i++)
        entry.words[part][i] = data[i] & mask[i];
    history = &tables->bank[bank & 1][meter];
    if (history->count == history->capacity) {
        history->capacity = history->capacity ? 2 * history->capacity : 4;
        history->items    = (meter_entry_t *)realloc(history->items,
                                                     history->capacity * sizeof history->items[0]);
    }
    history->items[history->count++] = entry;
}

static uint64_t bits(const uint32_t words[4], unsigned low, unsigned width)
{
    uint64_t value = 0;
    unsigned i;

    for (i = 0; i < width; i++) {
        unsigned bit = low + i;
        value |= (uint64_t)((words[bit / 32] >> (bit % 32)) & 1u) << i;
    }
    return value;
}

void cht_meter_cfg_unpack(const uint32_t words[3][4], cht_meter_cfg_t *cfg)
{
    unsigned w;
    unsigned x;

    memset(cfg, 0, sizeof *cfg);
    cfg->frames        = (int)bits(words[0], 0, 1);
    cfg->hold          = (int)bits(words[0], 1, 1);
    cfg->granule_shift = (unsigned)bits(words[0], 2, 5);
    cfg->hold_limit    = (uint32_t)bits(words[0], 7, 30);
    for (x = 0; x < 16; x++)
        cfg->admit[x] = (unsigned)bits(words[0], 64 + 2 * x, 2);
    for (w = 0; w < CHT_METER_WINDOWS; w++) {
        const uint32_t     *half   = words[1 + w / 2];
        unsigned            base   = 64 * (w % 2);
        cht_meter_window_t *window = &cfg->window[w];

        window->threshold    = bits(half, base, 44);
        window->near         = (unsigned)bits(half, base + 44, 6);
        window->far          = (unsigned)bits(half, base + 50, 6);
        window->enable       = (int)bits(half, base + 56, 1);
        window->jumping      = (int)bits(half, base + 57, 1);
        window->period_shift = (unsigned)bits(half, base + 58, 3);
    }
}

void cht_meter_cfg_at(const cht_meter_tables_t *tables, unsigned bank, unsigned meter,
                      unsigned version, cht_meter_cfg_t *cfg)
{
    const meter_entry_t *entry = entry_at(tables, bank, meter, version);
    uint32_t             zero[3][4];

    memset(zero, 0, sizeof zero);
    cht_meter_cfg_unpack(entry ? entry->words : zero, cfg);
}

/* ==========================================================================
 * Meter states of the scoreboard
 * ========================================================================== */

struct cht_meter_engine {
    unsigned           meters;
    cht_meter_state_t *state;
    int64_t            now;
    int                now_known;
    uint64_t           checks;
    uint64_t           verdicts[3];
};

cht_meter_engine_t *cht_meter_engine_create(unsigned meters)
{
    cht_meter_engine_t *engine = (cht_meter_engine_t *)calloc(1, sizeof *engine);

    engine->meters = meters;
    engine->state  = (cht_meter_state_t *)calloc(meters, sizeof(cht_meter_state_t));
    cht_meter_engine_reset(engine);
    return engine;
}

void cht_meter_engine_free(cht_meter_engine_t *engine)
{
    if (engine == NULL)
        return;
    free(engine->state);
    free(engine);
}

void cht_meter_engine_reset(cht_meter_engine_t *engine)
{
    unsigned m;

    for (m = 0; m < engine->meters; m++)
        cht_meter_state_clear(&engine->state[m]);
    engine->now_known = 0;
}

/* Local time unwrapped from the descriptors seen. A time load moves it
 * forward to the next occurrence of the loaded value and restarts every
 * meter, as a new granule exponent would. */
int64_t cht_meter_engine_time(cht_meter_engine_t *engine, uint32_t now, uint32_t time)
{
    if (!engine->now_known) {
        engine->now       = (int64_t)UINT64_C(0x100000000) + now;
        engine->now_known = 1;
    } else {
        engine->now += (int32_t)(now - (uint32_t)engine->now);
    }
    return engine->now + (int32_t)(time - now);
}

void cht_meter_engine_time_load(cht_meter_engine_t *engine, uint32_t value)
{
    unsigned m;

    if (engine->now_known)
        engine->now += (uint32_t)(value - (uint32_t)engine->now);
    for (m = 0; m < engine->meters; m++)
        engine->state[m].shift = SHIFT_NONE;
}

unsigned cht_meter_engine_check(cht_meter_engine_t *engine, const cht_meter_cfg_t *cfg,
                                unsigned meter, int64_t time, unsigned length,
                                cht_meter_result_t *result)
{
    unsigned verdict = cht_meter_check(cfg, &engine->state[meter % engine->meters], time, length,
                                       result);

    engine->checks++;
    engine->verdicts[verdict]++;
    return verdict;
}

/* Ring and running sum as a ring read issued at the time sees them (5.8) */
void cht_meter_engine_view(const cht_meter_engine_t *engine, const cht_meter_cfg_t *cfg,
                           unsigned meter, int64_t time, uint64_t slots[CHT_METER_RING],
                           uint64_t *sum, int64_t *granule)
{
    const cht_meter_state_t *state = &engine->state[meter % engine->meters];
    cht_meter_result_t       result;
    unsigned                 j;

    cht_meter_evaluate(cfg, state, time, 0, &result);
    for (j = 0; j < CHT_METER_RING; j++) {
        unsigned age = (unsigned)((uint64_t)(result.granule - 1 - (int64_t)j) % CHT_METER_RING);
        slots[j]     = age < result.passed ? state->sum : state->ring[j];
    }
    *sum     = state->sum;
    *granule = result.granule;
}

void cht_meter_engine_summary(const cht_meter_engine_t *engine, uint64_t counts[4])
{
    counts[0] = engine->checks;
    counts[1] = engine->verdicts[CHT_VERDICT_PASS];
    counts[2] = engine->verdicts[CHT_VERDICT_MARK];
    counts[3] = engine->verdicts[CHT_VERDICT_DROP];
}

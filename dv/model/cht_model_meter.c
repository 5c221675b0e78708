/* =============================================================================
 * cht_model_meter.c : profile meter rings, windows and verdicts
 * ========================================================================== */

#include <stdlib.h>
#include <string.h>

#include "cht_model_int.h"

/* ==========================================================================
 * Ring arithmetic
 * ========================================================================== */

static uint64_t sum_wrap(uint64_t value)
{
    return value & CHT_SUM_MASK;
}

void cht_meter_state_clear(cht_meter_state_t *state)
{
    memset(state, 0, sizeof *state);
}

/* Granule numbers are kept unwrapped. The sweeper of the specification keeps
 * the lag of the design from aliasing, so an exact lag is what the design
 * must match. */
static int64_t granule_of(const cht_meter_cfg_t *cfg, int64_t time)
{
    return time >> cfg->granule_shift;
}

/* R(i) at granule g of a ring last touched in granule G: entries of
 * granules G to g - 1 read as the running sum */
static uint64_t ring_value(const cht_meter_state_t *state, int64_t g, unsigned offset)
{
    int64_t n = g - (int64_t)offset;

    if (offset == 0 || n >= state->granule)
        return state->sum;
    return state->ring[(uint64_t)n % CHT_METER_RING];
}

static unsigned far_offset(const cht_meter_cfg_t *cfg, unsigned w, int64_t g)
{
    if (cfg->window[w].jumping)
        return (unsigned)((uint64_t)g & ((1u << cfg->window[w].period_shift) - 1u)) + 1u;
    return cfg->window[w].far;
}

static unsigned near_offset(const cht_meter_cfg_t *cfg, unsigned w)
{
    return cfg->window[w].jumping ? 0u : cfg->window[w].near;
}

void cht_meter_evaluate(const cht_meter_cfg_t *cfg, const cht_meter_state_t *state, int64_t time,
                        unsigned length, cht_meter_result_t *result)
{
    int64_t  g            = granule_of(cfg, time);
    uint64_t contribution = cfg->frames ? 1u : length;
    unsigned w;

    memset(result, 0, sizeof *result);
    /* A check dated at or before the last granule is evaluated there */
    if (g < state->granule)
        g = state->granule;
    result->granule = g;
    for (w = 0; w < CHT_METER_WINDOWS; w++) {
        uint64_t high = ring_value(state, g, near_offset(cfg, w));
        uint64_t low  = ring_value(state, g, far_offset(cfg, w, g));

        result->count[w] = sum_wrap(high - low);
        if (result->count[w] + contribution > cfg->window[w].threshold)
            result->index |= 1u << w;
    }
    result->verdict  = cfg->admit[result->index] & 3u;
    result->next_key = (uint32_t)((uint64_t)(g + 1) << cfg->granule_shift);
}

void cht_meter_commit(const cht_meter_cfg_t *cfg, cht_meter_state_t *state,
                      const cht_meter_result_t *result, unsigned length)
{
    int64_t n;

    if (result->verdict == CHT_VERDICT_DROP)
        return;
    for (n = state->granule; n < result->granule && n < state->granule + CHT_METER_RING; n++)
        state->ring[(uint64_t)n % CHT_METER_RING] = state->sum;
    state->sum     = sum_wrap(state->sum + (cfg->frames ? 1u : length));
    state->granule = result->granule;
}

unsigned cht_meter_check(const cht_meter_cfg_t *cfg, cht_meter_state_t *state, int64_t time,
                         unsigned length, cht_meter_result_t *result)
{
    cht_meter_evaluate(cfg, state, time, length, result);
    cht_meter_commit(cfg, state, result, length);
    return result->verdict;
}

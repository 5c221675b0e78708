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

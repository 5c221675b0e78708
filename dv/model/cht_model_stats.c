/* =============================================================================
 * cht_model_stats.c : expected statistics table entries
 * ========================================================================== */

#include <stdlib.h>
#include <string.h>

#include "cht_model_select.h"
#include "cht_model_select_int.h"

/* ==========================================================================
 * Events
 * ========================================================================== */

void cht_select_fate(cht_select_t *select, const cht_fate_t *fate)
{
    const cht_build_t *build    = &select->build;
    int                counted  = fate->stream_valid && fate->stream < build->streams;
    int                admitted = fate->read || fate->reason == CHT_REASON_HEAD_EXPIRY;

    if (counted) {
        stream_stats_t *stats = &select->stream[fate->stream];
        select->stream_used[fate->stream] = 1;
        if (admitted) {
            stats->admitted++;
            stats->admitted_bytes += fate->length;
            if (fate->marked < 0)
                select->unpredicted_marks = 1;
            else if (fate->marked)
                stats->marked++;
        }
        if (!fate->read)
            stats->dropped++;
    }
    if (admitted && fate->routed && fate->shaped && fate->sq < sq_count(build)) {
        select->sq_used[fate->sq] = 1;
        select->sq[fate->sq].enqueued++;
        if (fate->read)
            select->sq[fate->sq].released++;
    }
    if (fate->read && fate->routed && fate->port < build->ports) {
        unsigned tq = fate->port * CHT_NUM_TC + fate->traffic_class;
        select->tq_used[tq] = 1;
        select->tq[tq].frames++;
        select->tq[tq].bytes += fate->length;
    }
}

void cht_select_late(cht_select_t *select, unsigned sq)
{
    if (sq >= sq_count(&select->build))
        return;
    select->sq_used[sq] = 1;
    select->sq[sq].late++;
}

void cht_select_recheck(cht_select_t *select, unsigned sq, unsigned count)
{
    if (sq >= sq_count(&select->build) || count == 0)
        return;
    select->sq_used[sq] = 1;
    select->sq[sq].rechecks += count;
}

/* ==========================================================================
 * Entries
 * ========================================================================== */

static void put(uint32_t words[4], unsigned low, unsigned width, uint64_t value)
{
    unsigned bit;

    for (bit = 0; bit < width; bit++)
        if ((value >> bit) & 1u)
            words[(low + bit) / 32] |= 1u << ((low + bit) % 32);
}

/* Mask of the bits of a word that cht_stats_expect predicts */
uint32_t cht_stats_mask(const cht_select_t *select, unsigned table, unsigned word)
{
    if (table == TABLE_STAT_ADMIT && select->unpredicted_marks && (word == 2 || word == 3))
        return word == 2 ? 0x000000FFu : 0xFFFFFFF0u;
    return 0xFFFFFFFFu;
}

uint32_t cht_stats_expect(const cht_select_t *select, unsigned table, unsigned index,
                          unsigned word, int *known)
{
    uint32_t words[4] = {0, 0, 0, 0};

    *known = 1;
    if (table == TABLE_STAT_ADMIT && index < select->build.streams) {
        const stream_stats_t *stats = &select->stream[index];
        put(words, 0, 32, stats->admitted);
        put(words, 32, 40, stats->admitted_bytes);
        put(words, 72, 28, stats->marked);
        put(words, 100, 28, stats->dropped);
    } else if (table == TABLE_STAT_SQ && index < sq_count(&select->build)) {
        const sq_stats_t *stats = &select->sq[index];
        put(words, 0, 32, stats->enqueued);
        put(words, 32, 32, stats->released);
        put(words, 64, 32, stats->late);
        put(words, 96, 32, stats->rechecks);
    } else if (table == TABLE_STAT_TQ && index < select->build.ports * CHT_NUM_TC) {
        const tq_stats_t *stats = &select->tq[index];
        put(words, 0, 32, stats->frames);
        put(words, 32, 48, stats->bytes);
    }
    if (word >= 4) {
        *known = 0;
        return 0;
    }
    return words[word] & cht_stats_mask(select, table, word);
}

unsigned cht_stats_used(const cht_select_t *select, unsigned table, unsigned *indexes,
                        unsigned capacity)
{
    const uint8_t *used;
    unsigned       size;
    unsigned       index;
    unsigned       count = 0;

    if (table == TABLE_STAT_ADMIT) {
        used = select->stream_used;
        size = select->build.streams;
    } else if (table == TABLE_STAT_SQ) {
        used = select->sq_used;
        size = sq_count(&select->build);
    } else if (table == TABLE_STAT_TQ) {
        used = select->tq_used;
        size = select->build.ports * CHT_NUM_TC;
    } else {
        return 0;
    }
    for (index = 0; index < size && count < capacity; index++)
        if (used[index])
            indexes[count++] = index;
    return count;
}

/* =============================================================================
 * cht_model.c : descriptor fates, queue order and frame checks
 * ========================================================================== */

#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "cht_model_int.h"
#include "cht_model_select.h"

/* ==========================================================================
 * Timing constants of the specification
 * ========================================================================== */

/* A descriptor taken in cycle h reaches the queue manager in h + 4 at the
 * earliest. A frame whose read request left in cycle h is freed in h + 1 at
 * the latest. */
#define FILTER_LATENCY_MIN   4
#define FREE_AFTER_READ_MAX  1
/* A refusal is offered 4 cycles after the enqueue was taken, and a read
 * request no earlier than 9 cycles after it */
#define REFUSAL_LATENCY_MIN  4
#define READ_LATENCY_MIN     9
/* Frames that are dequeued but whose read request has not left */
#define DEQUEUED_UNREAD_MAX  4
/* Later descriptors scanned for a tighter bound on an enqueue cycle */
#define BOUND_LOOKAHEAD      4096
/* An APB write is executed in the core at most this many cycles before the
 * testbench reports its completion */
#define APB_WINDOW_DEFAULT   64
#define VERSIONS_MAX         8

/* An edit mode write is in csr this many cycles after its reported completion */
#define MODE_SETTLE          2

#define HANDLES              65536u
#define MESSAGES_MAX         256
#define PAST_START_LIMIT     (UINT64_C(1) << 30)

enum outcome { OUT_PENDING, OUT_DISCARD, OUT_READ };

enum pool { POOL_CLASS = 1, POOL_PORT = 2, POOL_SHARED = 4 };

#define ALLOW_ACCEPT 1u
#define ALLOW(reason) (1u << (reason))

/* ==========================================================================
 * Records
 * ========================================================================== */

typedef struct record {
    uint64_t      seq;
    cht_desc_in_t desc;
    uint64_t      cycle;
    uint32_t      now;
    cht_filter_t  route;
    int           route_valid;
    unsigned      queue;

    int      outcome;
    unsigned reason;
    uint64_t out_cycle;
    uint64_t select_first;
    uint32_t out_now;
    int      must_discard;
    int      judged;
    int      admitted;
    unsigned pools;

    int      released;
    uint64_t append_cycle;

    unsigned version;
    uint32_t eligibility;
    unsigned regulate_reason;
    int      meter_assumed;

    uint8_t *data;
    unsigned data_length;
    int      read_error;
    int      has_data;
    int      delivered;

    /* Channel of its read request and its beats at the MAC */
    unsigned channel;
    int      class_listed;
    uint64_t first_cycle;
    uint64_t done_cycle;

    /* Meter stage: hold-mode records are checked at their release key */
    int             metered;
    int             meter_verdict;
    int             hold;
    int             marked;
    int             check_marked;
    unsigned        meter;
    unsigned        meter_bank;
    uint32_t        key;
    cht_meter_cfg_t hold_cfg;

    /* Held head: its slot key and the checks seen on the probe */
    uint32_t hold_key;
    unsigned hold_checks;
    int      check_open;
    int      hold_passed;
    int      expect_pass;
    int      expect_mark;
    uint32_t expect_next;
    uint32_t check_time;

    /* Descriptor taken while a swap write was in flight */
    unsigned swap;
    unsigned bank;
    int      bank_known;
    int      bank_shown;
    int      bank_assumed;
    int      settled;
} record_t;

typedef struct {
    record_t **items;
    size_t     head;
    size_t     count;
    size_t     capacity;
} list_t;

static void list_push(list_t *list, record_t *record)
{
    if (list->count == list->capacity) {
        list->capacity = list->capacity ? 2 * list->capacity : 16;
        list->items    = (record_t **)realloc(list->items, list->capacity * sizeof(record_t *));
    }
    list->items[list->count++] = record;
}

static void list_clear(list_t *list)
{
    list->head  = 0;
    list->count = 0;
}

static void list_free(list_t *list)
{
    free(list->items);
    memset(list, 0, sizeof *list);
}

/* ==========================================================================
 * Admission counters
 * ========================================================================== */

/* Held descriptors as an interval, per counter: stream occupancy, class
 * reserve, port reserve, class share of the shared pool, shared pool and
 * all held */
typedef struct {
    unsigned occupancy;
    unsigned class_reserved;
    unsigned port_reserved;
    unsigned class_shared;
    unsigned shared_used;
    unsigned total;
    unsigned count;
} counter_map_t;

typedef struct {
    uint32_t  base;
    uint64_t *cycles;
    size_t    count;
    size_t    capacity;
} event_log_t;

static void event_add(event_log_t *log, uint64_t cycle)
{
    if (log->count == log->capacity) {
        log->capacity = log->capacity ? 2 * log->capacity : 256;
        log->cycles   = (uint64_t *)realloc(log->cycles, log->capacity * sizeof(uint64_t));
    }
    log->cycles[log->count++] = cycle;
}

static void event_load(event_log_t *log, uint32_t value)
{
    log->base  = value;
    log->count = 0;
}

/* Events counted by the end of cycle first are certainly visible, events up
 * to cycle last may be */
static void event_range(const event_log_t *log, uint64_t first, uint64_t last, uint32_t *low,
                        uint32_t *high)
{
    size_t certain  = 0;
    size_t possible = 0;
    size_t i;

    for (i = 0; i < log->count; i++) {
        if (log->cycles[i] <= first)
            certain++;
        if (log->cycles[i] <= last)
            possible++;
    }
    *low  = log->base + (uint32_t)certain;
    *high = log->base + (uint32_t)possible;
}

/* A COMMAND write with SWAP set, from its setup phase to its completion */
typedef struct {
    size_t   first_seq;
    size_t   end_seq;
    int      open;
    int      applied;
    unsigned old_bank;
    unsigned version;
    size_t   new_first;
    size_t   old_last;
    int      reversed;
} swap_t;

/* A read whose port may have had a byte limit of 0, judged once every write
 * that can have been executed by its latest selection has been reported */
typedef struct {
    uint32_t handle;
    unsigned port;
    uint64_t earliest;
    uint64_t latest;
    uint64_t read;
} limit_check_t;

struct cht_model {
    cht_build_t   build;
    int           large;
    int           verbose;
    unsigned      apb_window;
    cht_config_t  config;
    counter_map_t counters;
    int64_t      *held_min;
    int64_t      *held_max;

    record_t **records;
    size_t     record_count;
    size_t     record_capacity;
    size_t     judge_next;

    record_t **pending_by_handle;
    record_t **data_by_handle;
    record_t **last_by_handle;
    list_t    *shaper;
    list_t    *transmission;
    list_t    *releases;
    list_t    *appended;
    uint64_t  *last_read;
    list_t     port_out[CHT_MAX_PORTS][CHT_CHANNELS];
    list_t    *class_out;
    list_t     reads;
    size_t     free_next;
    uint64_t  *seen_cycle;
    uint32_t  *seen_time;
    size_t     seen_count;
    size_t     seen_capacity;
    int        release_probe;
    uint64_t   cycle;

    cht_regulators_t *regulators;
    size_t            regulate_next;
    size_t            settle_next;

    record_t **open_check;
    uint64_t   held_counts[CHT_HELD_COUNTS];

    swap_t  *swaps;
    size_t   swap_count;
    size_t   swap_capacity;
    uint64_t window_counts[CHT_WINDOW_COUNTS];

    uint64_t checks;
    uint64_t errors;
    uint64_t descriptors;
    uint64_t read_count;
    uint64_t frames;
    uint64_t releases_seen;
    uint64_t ambiguous;
    uint64_t two_outcome;
    uint64_t mode_frames;
    uint64_t mode_ambiguous;
    unsigned mode_floor[CHT_MAX_PORTS][CHT_CHANNELS];
    int      mode_chosen[CHT_MAX_PORTS];
    uint64_t contested;
    uint64_t discards[CHT_NUM_REASONS];
    uint64_t reset_lost;

    cht_meter_engine_t *meter;

    /* Event counters as the register file keeps them: the value of the
     * last write and the cycles of the events since */
    event_log_t drop_log[CHT_NUM_REASONS];
    event_log_t error_log[3][CHT_MAX_PORTS];
    uint32_t    scratch;
    uint32_t    time_load_value;
    int         table_word_known[4];

    char    *messages[MESSAGES_MAX];
    unsigned message_head;
    unsigned message_count;

    cht_select_t *select;

    cht_time_base_t *time_base;

    limit_check_t *limit_checks;
    size_t         limit_count;
    size_t         limit_capacity;

    uint64_t channel_counts[CHT_CHANNEL_COUNTS];
    uint64_t hold_counts[CHT_HOLD_COUNTS];
    uint64_t hold_next;
    int      hold_started;
    uint64_t hold_bad_until[CHT_MAX_PORTS];
};

static unsigned shaper_queues(const cht_build_t *build)
{
    return build->ports * build->ports * CHT_NUM_LC;
}

/* ==========================================================================
 * Messages
 * ========================================================================== */

static void message(cht_model_t *model, int error, const char *format, ...)
{
    char     text[512];
    va_list  args;
    unsigned slot;

    va_start(args, format);
    vsnprintf(text, sizeof text, format, args);
    va_end(args);
    if (error)
        model->errors++;
    else if (!model->verbose)
        return;
    if (model->message_count == MESSAGES_MAX) {
        free(model->messages[model->message_head]);
        model->message_head = (model->message_head + 1) % MESSAGES_MAX;
        model->message_count--;
    }
    slot = (model->message_head + model->message_count) % MESSAGES_MAX;
    model->messages[slot] = (char *)malloc(strlen(text) + 8);
    sprintf(model->messages[slot], "%s%s", error ? "ERROR " : "", text);
    model->message_count++;
}

#define CHECK(model, condition, ...)                    \
    do {                                                \
        (model)->checks++;                              \
        if (!(condition))                               \
            message((model), 1, __VA_ARGS__);           \
    } while (0)

const char *cht_model_next_message(cht_model_t *model)
{
    static char text[512];

    if (model->message_count == 0)
        return NULL;
    snprintf(text, sizeof text, "%s", model->messages[model->message_head]);
    free(model->messages[model->message_head]);
    model->messages[model->message_head] = NULL;
    model->message_head                  = (model->message_head + 1) % MESSAGES_MAX;
    model->message_count--;
    return text;
}

uint64_t cht_model_checks(const cht_model_t *model)
{
    return model->checks;
}

uint64_t cht_model_errors(const cht_model_t *model)
{
    return model->errors;
}

const cht_build_t *cht_model_build(const cht_model_t *model)
{
    return &model->build;
}

unsigned cht_model_drop_count(const cht_model_t *model, unsigned reason)
{
    return reason < CHT_NUM_REASONS ? (unsigned)model->discards[reason] : 0;
}

void cht_model_set_verbose(cht_model_t *model, int verbose)
{
    model->verbose = verbose;
}

/* ==========================================================================
 * Creation and reset
 * ========================================================================== */

static void counters_layout(cht_model_t *model)
{
    counter_map_t *map   = &model->counters;
    unsigned       ports = model->build.ports;

    map->occupancy      = 0;
    map->class_reserved = map->occupancy + model->build.streams;
    map->port_reserved  = map->class_reserved + ports * CHT_NUM_TC;
    map->class_shared   = map->port_reserved + ports;
    map->shared_used    = map->class_shared + ports * CHT_NUM_TC;
    map->total          = map->shared_used + 1;
    map->count          = map->total + 1;
}

static void epoch_clear(cht_model_t *model)
{
    size_t   i;
    unsigned q;

    for (i = 0; i < model->record_count; i++) {
        record_t *record = model->records[i];
        if (record->outcome == OUT_PENDING ||
            (record->outcome == OUT_READ && !record->delivered))
            model->reset_lost++;
        free(record->data);
        free(record);
    }
    model->record_count  = 0;
    model->judge_next    = 0;
    model->regulate_next = 0;
    memset(model->pending_by_handle, 0, HANDLES * sizeof(record_t *));
    memset(model->data_by_handle, 0, HANDLES * sizeof(record_t *));
    memset(model->last_by_handle, 0, HANDLES * sizeof(record_t *));
    if (model->open_check)
        memset(model->open_check, 0, shaper_queues(&model->build) * sizeof(record_t *));
    model->settle_next = 0;
    model->swap_count  = 0;
    for (q = 0; q < shaper_queues(&model->build); q++) {
        list_clear(&model->shaper[q]);
        list_clear(&model->releases[q]);
    }
    for (q = 0; q < model->build.ports * CHT_NUM_TC; q++) {
        list_clear(&model->transmission[q]);
        list_clear(&model->appended[q]);
        list_clear(&model->class_out[q]);
        model->last_read[q] = 0;
    }
    for (q = 0; q < CHT_MAX_PORTS * CHT_CHANNELS; q++)
        list_clear(&model->port_out[q / CHT_CHANNELS][q % CHT_CHANNELS]);
    list_clear(&model->reads);
    model->free_next     = 0;
    model->seen_count    = 0;
    for (q = 0; q < CHT_NUM_REASONS; q++)
        event_load(&model->drop_log[q], 0);
    for (q = 0; q < 3 * CHT_MAX_PORTS; q++)
        event_load(&model->error_log[q / CHT_MAX_PORTS][q % CHT_MAX_PORTS], 0);
    model->scratch          = 0;
    model->time_load_value  = 0;
    for (q = 0; q < 4; q++)
        model->table_word_known[q] = 1;
    model->release_probe = 0;
    if (model->meter)
        cht_meter_engine_reset(model->meter);
    memset(model->held_min, 0, model->counters.count * sizeof(int64_t));
    memset(model->held_max, 0, model->counters.count * sizeof(int64_t));
}

cht_model_t *cht_model_create(int large)
{
    cht_model_t *model = (cht_model_t *)calloc(1, sizeof(cht_model_t));
    unsigned     queues;

    model->large = large;
    if (large) {
        model->build.ports          = 16;
        model->build.line_rate_mbps = 10000;
        model->build.streams        = 4096;
        model->build.meters         = 1024;
        model->build.descriptors    = 16384;
    } else {
        model->build.ports          = 8;
        model->build.line_rate_mbps = 2500;
        model->build.streams        = 1024;
        model->build.meters         = 256;
        model->build.descriptors    = 4096;
    }
    model->apb_window = APB_WINDOW_DEFAULT;
    model->meter      = cht_meter_engine_create(model->build.meters);
    cht_config_init(&model->config, &model->build, large);
    counters_layout(model);
    model->regulators        = cht_regulators_create(&model->build);
    model->held_min          = (int64_t *)calloc(model->counters.count, sizeof(int64_t));
    model->held_max          = (int64_t *)calloc(model->counters.count, sizeof(int64_t));
    model->pending_by_handle = (record_t **)calloc(HANDLES, sizeof(record_t *));
    model->data_by_handle    = (record_t **)calloc(HANDLES, sizeof(record_t *));
    model->last_by_handle    = (record_t **)calloc(HANDLES, sizeof(record_t *));
    model->open_check        = (record_t **)calloc(shaper_queues(&model->build),
                                                   sizeof(record_t *));
    queues                   = shaper_queues(&model->build);
    model->shaper            = (list_t *)calloc(queues, sizeof(list_t));
    model->releases          = (list_t *)calloc(queues, sizeof(list_t));
    model->transmission      = (list_t *)calloc(model->build.ports * CHT_NUM_TC, sizeof(list_t));
    model->appended          = (list_t *)calloc(model->build.ports * CHT_NUM_TC, sizeof(list_t));
    model->class_out         = (list_t *)calloc(model->build.ports * CHT_NUM_TC, sizeof(list_t));
    model->last_read         = (uint64_t *)calloc(model->build.ports * CHT_NUM_TC,
                                                  sizeof(uint64_t));
    model->select            = cht_select_create(&model->build);
    model->time_base         = cht_time_base_create();
    return model;
}

void cht_model_destroy(cht_model_t *model)
{
    unsigned q;

    epoch_clear(model);
    for (q = 0; q < shaper_queues(&model->build); q++) {
        list_free(&model->shaper[q]);
        list_free(&model->releases[q]);
    }
    for (q = 0; q < model->build.ports * CHT_NUM_TC; q++) {
        list_free(&model->transmission[q]);
        list_free(&model->appended[q]);
        list_free(&model->class_out[q]);
    }
    for (q = 0; q < CHT_MAX_PORTS * CHT_CHANNELS; q++)
        list_free(&model->port_out[q / CHT_CHANNELS][q % CHT_CHANNELS]);
    list_free(&model->reads);
    free(model->appended);
    free(model->class_out);
    free(model->last_read);
    while (cht_model_next_message(model))
        ;
    cht_config_free(&model->config, &model->build);
    cht_regulators_destroy(model->regulators);
    cht_meter_engine_free(model->meter);
    for (q = 0; q < CHT_NUM_REASONS; q++)
        free(model->drop_log[q].cycles);
    for (q = 0; q < 3 * CHT_MAX_PORTS; q++)
        free(model->error_log[q / CHT_MAX_PORTS][q % CHT_MAX_PORTS].cycles);
    free(model->records);
    free(model->seen_cycle);
    free(model->seen_time);
    free(model->held_min);
    free(model->held_max);
    free(model->pending_by_handle);
    free(model->data_by_handle);
    free(model->last_by_handle);
    free(model->open_check);
    free(model->swaps);
    free(model->shaper);
    free(model->releases);
    free(model->transmission);
    free(model->limit_checks);
    cht_select_destroy(model->select);
    cht_time_base_destroy(model->time_base);
    free(model);
}

void cht_model_set_apb_window(cht_model_t *model, unsigned cycles)
{
    model->apb_window = cycles;
    cht_select_set_apb_window(model->select, cycles);
}

static void judge_limits(cht_model_t *model, int final);

static void advance(cht_model_t *model, uint64_t cycle)
{
    if (cycle > model->cycle)
        model->cycle = cycle;
    if (model->limit_count)
        judge_limits(model, 0);
}

cht_select_t *cht_model_select(cht_model_t *model)
{
    return model->select;
}

/* Selection and statistics hook for every fate */
static void select_fate(cht_model_t *model, const record_t *record)
{
    cht_fate_t fate;

    fate.stream_valid  = record->desc.stream_valid;
    fate.stream        = record->desc.stream;
    fate.routed        = record->route_valid;
    fate.shaped        = record->route.shaped;
    fate.sq            = record->route.shaped ? record->queue : 0;
    fate.port          = record->desc.egress_port;
    fate.traffic_class = record->route.traffic_class;
    fate.length        = record->desc.length;
    fate.bank          = record->route.bank;
    fate.read          = record->outcome == OUT_READ;
    fate.reason        = record->reason;
    fate.marked        = record->marked;
    cht_select_fate(model->select, &fate);
}

static void hold_judge(cht_model_t *model, uint64_t upto);

void cht_model_core_reset(cht_model_t *model)
{
    judge_limits(model, 1);
    if (model->hold_started) {
        hold_judge(model, cht_select_history_cycle(model->select));
        model->hold_next = cht_select_history_cycle(model->select) + 1;
    }
    epoch_clear(model);
    cht_select_reset(model->select);
    cht_config_reset(&model->config, &model->build, model->large);
    cht_regulators_reset(model->regulators);
    memset(model->mode_floor, 0, sizeof model->mode_floor);
    cht_time_base_destroy(model->time_base);
    model->time_base = cht_time_base_create();
}

static void settle_upto(cht_model_t *model, size_t end, int force);
static void regulate_upto(cht_model_t *model, const record_t *record);

/* A list must leave idle less than 2^30 ns after its base_time, because the
 * engine compares list times on their low 32 bits once the list runs. The
 * swap is dated at its earliest execution, so a report is certain, and a
 * base within the APB window of the limit passes. */
static void past_start_check(cht_model_t *model)
{
    unsigned port;

    for (port = 0; port < model->build.ports; port++) {
        uint64_t base;
        uint64_t leave;

        if (!cht_select_list_start(model->select, port, &base, &leave))
            continue;
        CHECK(model, base >= leave || leave - base < PAST_START_LIMIT,
              "testbench broke a rule for the user: the gate list of port %u leaves idle at "
              "%llu ns, %llu ns after its base_time %llu ns, and must do so less than 2^30 ns "
              "after it", port, (unsigned long long)leave, (unsigned long long)(leave - base),
              (unsigned long long)base);
    }
}

void cht_model_apb_write_at(cht_model_t *model, uint32_t addr, uint32_t data, uint64_t cycle)
{
    unsigned index;
    unsigned swaps;
    int      kept;

    advance(model, cycle);
    if (addr == 0x0030u && (data & 1u)) {
        /* A load is accepted only while the block is idle, so every record
         * taken before it has already passed the regulator stage with the
         * stored times of the old time base */
        settle_upto(model, model->record_count, 1);
        if (model->record_count)
            regulate_upto(model, model->records[model->record_count - 1]);
        cht_meter_engine_time_load(model->meter, model->time_load_value);
        model->seen_count = 0;
        cht_regulators_time_load(model->regulators);
    }
    if (addr == 0x0098u && (data & 1u))
        cht_regulators_table_write(
            model->regulators, model->config.table_select,
            cht_config_csr(&model->config, cht_config_latest(&model->config))->active_bank ^ 1u,
            model->config.table_index, cht_config_latest(&model->config) + 1,
            model->config.table_data);
    if (addr == 0x0018u)
        model->scratch = data;
    if (addr == 0x0034u)
        model->time_load_value = data;
    if (addr >= 0x0088u && addr < 0x0098u)
        model->table_word_known[(addr - 0x0088u) / 4] = 1;
    if (addr == 0x0098u && !(data & 1u))
        for (index = 0; index < 4; index++)
            model->table_word_known[index] = model->config.table_select == 0;
    if (addr >= 0x0100u && addr < 0x0100u + 4 * CHT_NUM_REASONS)
        event_load(&model->drop_log[(addr - 0x0100u) / 4], data);
    for (index = 0; index < model->build.ports; index++)
        if (addr >= 0x0200u + 16 * index && addr < 0x020Cu + 16 * index)
            event_load(&model->error_log[(addr - 0x0200u - 16 * index) / 4][index], data);
    cht_config_write(&model->config, &model->build, addr, data, cycle);
    swaps = cht_select_swap_total(model->select);
    kept  = cht_select_apb_write(model->select, addr, data, cycle,
                                 cht_config_csr(&model->config, cht_config_latest(&model->config))
                                     ->active_bank,
                                 model->config.table_select, model->config.table_index,
                                 model->config.table_data);
    if (addr == 0x0030u && (data & 4u))
        CHECK(model, kept, "swap %u since the last core reset exceeds the %u swaps that the "
              "model keeps, so the gate, hold_request and bank checks cannot follow it or any "
              "later swap", cht_select_swap_writes(model->select), CHT_SELECT_SWAPS);
    if (cht_select_swap_total(model->select) != swaps)
        past_start_check(model);
}

/* ==========================================================================
 * Local time
 * ========================================================================== */

static void time_seen(cht_model_t *model, uint64_t cycle, uint32_t now)
{
    if (model->seen_count && cycle < model->seen_cycle[model->seen_count - 1])
        return;
    if (model->seen_count == model->seen_capacity) {
        model->seen_capacity = model->seen_capacity ? 2 * model->seen_capacity : 1024;
        model->seen_cycle    = (uint64_t *)realloc(model->seen_cycle,
                                                   model->seen_capacity * sizeof(uint64_t));
        model->seen_time     = (uint32_t *)realloc(model->seen_time,
                                                   model->seen_capacity * sizeof(uint32_t));
    }
    model->seen_cycle[model->seen_count] = cycle;
    model->seen_time[model->seen_count]  = now;
    model->seen_count++;
}

/* Latest local time possible in a cycle. Local time gains at most one tick
 * per cycle and never goes back, except at a time load, which clears the
 * history. Returns 0 in *known when no time has been seen. */
static uint32_t time_bound(const cht_model_t *model, uint64_t cycle, int *known)
{
    size_t   low  = 0;
    size_t   high = model->seen_count;
    uint32_t bound;

    *known = model->seen_count != 0;
    if (!*known)
        return 0;
    while (low < high) {
        size_t middle = (low + high) / 2;
        if (model->seen_cycle[middle] < cycle)
            low = middle + 1;
        else
            high = middle;
    }
    if (low == 0)
        return model->seen_time[0];
    bound = model->seen_time[low - 1] + (uint32_t)(cycle - model->seen_cycle[low - 1] > 0x3FFFFFFFu
                                                       ? 0x3FFFFFFFu
                                                       : cycle - model->seen_cycle[low - 1]);
    if (low < model->seen_count && cht_time_before(model->seen_time[low], bound))
        bound = model->seen_time[low];
    return bound;
}

/* ==========================================================================
 * Filter queries
 * ========================================================================== */

int cht_model_filter(cht_model_t *model, const cht_desc_in_t *desc, unsigned *traffic_class,
                     int *shaped, unsigned *latency_class)
{
    cht_filter_t result;
    unsigned     version = cht_config_latest(&model->config);

    cht_config_filter(&model->config, &model->build, desc, version, version, &result);
    *traffic_class = result.traffic_class;
    *shaped        = result.shaped;
    *latency_class = result.latency_class;
    return (int)result.reason;
}

/* Filter reason of a descriptor taken now with the given bank active */
int cht_model_filter_bank(cht_model_t *model, const cht_desc_in_t *desc, unsigned bank)
{
    cht_filter_t result;

    cht_config_filter_bank(&model->config, &model->build, desc, bank,
                           cht_config_latest(&model->config), &result);
    return (int)result.reason;
}

void cht_model_stream_entry(const cht_model_t *model, unsigned bank, unsigned stream,
                            cht_stream_entry_t *entry)
{
    cht_config_entry(&model->config, bank, stream, cht_config_latest(&model->config), entry);
}

static void set_route(cht_model_t *model, record_t *record, const cht_filter_t *route)
{
    const cht_desc_in_t *desc = &record->desc;

    record->route       = *route;
    record->route_valid = route->reason == CHT_REASON_NONE;
    if (route->shaped)
        record->queue = (desc->egress_port * model->build.ports + desc->ingress_port) * CHT_NUM_LC +
                        route->latency_class;
    else
        record->queue = desc->egress_port * CHT_NUM_TC + route->traffic_class;
}

/* ==========================================================================
 * Descriptor intake
 * ========================================================================== */

static void meter_route(cht_model_t *model, record_t *record, unsigned version);
static void hold_expiry(cht_model_t *model, record_t *record, uint32_t now);

/* Settle age: a descriptor this many cycles old whose filter discard has not
 * been seen passed the filter, while no output of the filter is stalled */
#define SETTLE_AGE 24

static void filter_in_bank(const cht_model_t *model, const record_t *record, unsigned bank,
                           cht_filter_t *result)
{
    cht_config_filter_bank(&model->config, &model->build, &record->desc, bank, record->version,
                           result);
}

static int same_fate(const cht_model_t *model, const record_t *record, unsigned old_bank,
                     const cht_filter_t results[2])
{
    const cht_csr_t   *csr = cht_config_csr(&model->config, record->version);
    cht_stream_entry_t entries[2];
    unsigned           b;

    if (results[0].shaped != results[1].shaped ||
        results[0].latency_class != results[1].latency_class ||
        results[0].traffic_class != results[1].traffic_class ||
        results[0].share != results[1].share)
        return 0;
    if (memcmp(&csr->buffer[0], &csr->buffer[1], sizeof csr->buffer[0]) != 0)
        return 0;
    if (!record->desc.stream_valid)
        return 1;
    for (b = 0; b < 2; b++)
        cht_config_entry(&model->config, old_bank ^ b, record->desc.stream, record->version,
                         &entries[b]);
    if (entries[0].meter_valid != entries[1].meter_valid ||
        entries[0].regulator_valid != entries[1].regulator_valid ||
        entries[0].damp != entries[1].damp)
        return 0;
    if (entries[0].meter_valid) {
        cht_meter_cfg_t meters[2];

        if (entries[0].meter != entries[1].meter)
            return 0;
        for (b = 0; b < 2; b++)
            cht_meter_cfg_at(model->config.meters, old_bank ^ b,
                             entries[0].meter % model->build.meters, record->version, &meters[b]);
        if (memcmp(&meters[0], &meters[1], sizeof meters[0]) != 0)
            return 0;
    }
    if (!results[0].shaped)
        return 1;
    if (entries[0].regulator_valid) {
        cht_regulator_entry_t regulators[2];

        if (entries[0].regulator != entries[1].regulator)
            return 0;
        for (b = 0; b < 2; b++)
            cht_regulator_entry(model->regulators, old_bank ^ b, entries[0].regulator,
                                record->version, &regulators[b]);
        if (memcmp(&regulators[0], &regulators[1], sizeof regulators[0]) != 0)
            return 0;
    }
    if (entries[0].damp &&
        (cht_damper_delta(model->regulators, old_bank, record->desc.egress_port,
                          results[0].latency_class, record->version) !=
             cht_damper_delta(model->regulators, old_bank ^ 1u, record->desc.egress_port,
                              results[0].latency_class, record->version) ||
         cht_damper_link_delay(model->regulators, old_bank, record->desc.ingress_port,
                               record->version) !=
             cht_damper_link_delay(model->regulators, old_bank ^ 1u, record->desc.ingress_port,
                                   record->version)))
        return 0;
    return 1;
}

/* Bank of a descriptor taken during a swap write, from the verdicts of the
 * other descriptors of that write. The verdicts switch once, in intake
 * order. */
static int bank_from_order(cht_model_t *model, record_t *record)
{
    const swap_t *swap = &model->swaps[record->swap - 1];

    if (!swap->open && !swap->applied)
        record->bank = swap->old_bank;
    else if (record->seq > swap->new_first && swap->new_first != SIZE_MAX)
        record->bank = swap->old_bank ^ 1u;
    else if (record->seq + 1 < swap->old_last)
        record->bank = swap->old_bank;
    else
        return 0;
    record->bank_known = 1;
    model->window_counts[CHT_WINDOW_ORDERED]++;
    return 1;
}

/* A descriptor whose verdict has not shown its bank when a later event
 * needs its fate. One that only one bank passes is taken as passing, and a
 * filter discard of it that comes afterwards is reported. */
static void bank_assume(cht_model_t *model, record_t *record)
{
    const swap_t *swap = &model->swaps[record->swap - 1];
    cht_filter_t  results[2];
    unsigned      b;

    for (b = 0; b < 2; b++)
        filter_in_bank(model, record, swap->old_bank ^ b, &results[b]);
    record->bank = swap->old_bank;
    if ((results[0].reason == CHT_REASON_NONE) != (results[1].reason == CHT_REASON_NONE)) {
        record->bank         = results[0].reason == CHT_REASON_NONE ? swap->old_bank
                                                                    : swap->old_bank ^ 1u;
        record->bank_known   = 1;
        record->bank_assumed = 1;
        model->window_counts[CHT_WINDOW_ASSUMED]++;
    } else if (results[0].reason != CHT_REASON_NONE) {
        /* Discarded by the filter in both banks, the discard shows which */
    } else if (same_fate(model, record, swap->old_bank, results)) {
        model->window_counts[CHT_WINDOW_SAME]++;
    } else {
        CHECK(model, 0, "handle 0x%04x, taken during swap write %u, passes the filter in both "
              "banks, which give it different fates, and no verdict shows which bank it took",
              record->desc.handle, record->swap);
    }
}

/* The verdict of a descriptor taken during a swap write shows its bank when
 * only one bank gives that verdict. A filter reason shows the bank that
 * gives it, and a read or a later discard the bank that passes it. */
static void bank_from_verdict(cht_model_t *model, record_t *record, int read, unsigned reason)
{
    swap_t      *swap;
    cht_filter_t results[2];
    int          match[2];
    unsigned     bank;
    unsigned     b;

    if (!record->swap)
        return;
    swap = &model->swaps[record->swap - 1];
    if (!swap->applied && !swap->open)
        return;
    for (b = 0; b < 2; b++) {
        filter_in_bank(model, record, swap->old_bank ^ b, &results[b]);
        match[b] = !read && reason >= CHT_REASON_MALFORMED && reason <= CHT_REASON_CLASS_MAP
                       ? results[b].reason == reason
                       : results[b].reason == CHT_REASON_NONE;
    }
    if (match[0] == match[1])
        return;
    bank = match[0] ? swap->old_bank : swap->old_bank ^ 1u;
    if (record->bank_known)
        CHECK(model, record->bank == bank,
              "handle 0x%04x, taken during swap write %u, shows bank %u by its verdict, but the "
              "model had to take bank %u %s", record->desc.handle, record->swap, bank,
              record->bank, record->bank_assumed ? "before its filter result was seen"
                                                 : "from the verdicts of the other descriptors");
    record->bank       = bank;
    record->bank_known = 1;
    record->bank_shown = 1;
    model->window_counts[CHT_WINDOW_SHOWN]++;
    if (bank != swap->old_bank && (swap->new_first == SIZE_MAX || record->seq < swap->new_first))
        swap->new_first = record->seq;
    if (bank == swap->old_bank && record->seq + 1 > swap->old_last)
        swap->old_last = record->seq + 1;
    if (swap->new_first != SIZE_MAX && swap->old_last > swap->new_first + 1 && !swap->reversed) {
        swap->reversed = 1;
        CHECK(model, 0, "swap write %u: handle 0x%04x shows the old bank after a descriptor "
              "taken before it showed the new one", record->swap, record->desc.handle);
    }
}

/* Route, meter check and queue place of one descriptor, in intake order. A
 * descriptor of a swap write waits until its bank is known, or until force
 * is set. */
static int settle_one(cht_model_t *model, record_t *record, int force)
{
    cht_filter_t route;
    unsigned     bank;

    if (record->settled)
        return 1;
    if (record->swap && !record->bank_known && !bank_from_order(model, record)) {
        if (!force)
            return 0;
        bank_assume(model, record);
    }
    bank = record->swap ? record->bank
                        : cht_config_csr(&model->config, record->version)->active_bank;
    filter_in_bank(model, record, bank, &route);
    set_route(model, record, &route);
    meter_route(model, record, record->version);
    if (record->swap && record->metered)
        model->window_counts[CHT_WINDOW_METERED]++;
    if (record->route_valid) {
        if (route.shaped) {
            list_push(&model->shaper[record->queue], record);
            list_push(&model->releases[record->queue], record);
        } else {
            list_push(&model->transmission[record->queue], record);
        }
    }
    record->settled = 1;
    message(model, 0, "descriptor handle 0x%04x cycle %llu bank %u filter %u %s queue %u",
            record->desc.handle, (unsigned long long)record->cycle, bank, route.reason,
            route.shaped ? "sq" : "tq", record->queue);
    return 1;
}

/* Settles every descriptor before end, forcing those that wait */
static void settle_upto(cht_model_t *model, size_t end, int force)
{
    if (end > model->record_count)
        end = model->record_count;
    while (model->settle_next < end && settle_one(model, model->records[model->settle_next], force))
        model->settle_next++;
}

/* Settles what can be settled, forcing descriptors past the settle age */
static void settle_aged(cht_model_t *model)
{
    while (model->settle_next < model->record_count) {
        record_t *record = model->records[model->settle_next];
        if (!settle_one(model, record, record->cycle + SETTLE_AGE <= model->cycle))
            return;
        model->settle_next++;
    }
}

void cht_model_swap_open(cht_model_t *model, uint64_t cycle)
{
    swap_t *swap;

    advance(model, cycle);
    if (model->swap_count == model->swap_capacity) {
        model->swap_capacity = model->swap_capacity ? 2 * model->swap_capacity : 16;
        model->swaps = (swap_t *)realloc(model->swaps, model->swap_capacity * sizeof(swap_t));
    }
    swap = &model->swaps[model->swap_count++];
    memset(swap, 0, sizeof *swap);
    swap->first_seq = model->record_count;
    swap->end_seq   = model->record_count;
    swap->open      = 1;
    swap->old_bank  = cht_config_csr(&model->config, cht_config_latest(&model->config))
                         ->active_bank;
    swap->new_first = SIZE_MAX;
}

/* Called after the completion of the write has been reported, or with
 * applied = 0 when it was refused */
void cht_model_swap_close(cht_model_t *model, uint64_t cycle, int applied)
{
    swap_t *swap;

    advance(model, cycle);
    if (model->swap_count == 0 || !model->swaps[model->swap_count - 1].open)
        return;
    swap          = &model->swaps[model->swap_count - 1];
    swap->open    = 0;
    swap->applied = applied;
    swap->end_seq = model->record_count;
    swap->version = cht_config_latest(&model->config);
    settle_aged(model);
}

uint64_t cht_model_window_count(const cht_model_t *model, unsigned which)
{
    return which < CHT_WINDOW_COUNTS ? model->window_counts[which] : 0;
}

/* A swap whose write started after the descriptor was taken */
static int swap_after(const cht_model_t *model, unsigned version, const record_t *record)
{
    size_t i;

    for (i = 0; i < model->swap_count; i++)
        if (model->swaps[i].applied && model->swaps[i].version == version)
            return record->seq < model->swaps[i].first_seq;
    return 0;
}

void cht_model_descriptor(cht_model_t *model, const cht_desc_in_t *desc, uint64_t cycle,
                          uint32_t now)
{
    record_t *record;
    unsigned  version = cht_config_latest(&model->config);

    advance(model, cycle);
    model->descriptors++;
    CHECK(model, model->pending_by_handle[desc->handle & 0xFFFFu] == NULL,
          "descriptor handle 0x%04x taken in cycle %llu while an earlier descriptor with that "
          "handle has no fate yet", desc->handle, (unsigned long long)cycle);

    record        = (record_t *)calloc(1, sizeof(record_t));
    record->seq   = model->record_count;
    record->desc  = *desc;
    record->cycle = cycle;
    record->now   = now;
    record->version     = version;
    record->eligibility = desc->proc_time;
    record->key         = desc->proc_time;
    if (model->swap_count && model->swaps[model->swap_count - 1].open) {
        record->swap = (unsigned)model->swap_count;
        model->window_counts[CHT_WINDOW_TAKEN]++;
    }
    time_seen(model, cycle, now);

    if (model->record_count == model->record_capacity) {
        model->record_capacity = model->record_capacity ? 2 * model->record_capacity : 1024;
        model->records         = (record_t **)realloc(model->records,
                                                      model->record_capacity * sizeof(record_t *));
    }
    model->records[model->record_count++]            = record;
    model->pending_by_handle[desc->handle & 0xFFFFu] = record;
    model->last_by_handle[desc->handle & 0xFFFFu]    = record;
    settle_aged(model);
}

/* ==========================================================================
 * Regulators and dampers
 * ========================================================================== */

/* Shaped frames pass the regulator in acceptance order. A frame that the
 * filter or its meter dropped never reaches it. A meter verdict that is not
 * known yet is taken as a pass, and a later meter discard of that frame is
 * reported, because every later eligibility would then be wrong. */
static void regulate(cht_model_t *model, record_t *record)
{
    cht_regulator_frame_t frame;
    cht_stream_entry_t    entry;
    int                   late;

    if (!record->route_valid || !record->route.shaped)
        return;
    if (record->outcome == OUT_DISCARD && record->reason <= CHT_REASON_METER)
        return;
    cht_config_entry(&model->config, record->route.bank, record->desc.stream, record->version,
                     &entry);
    if (record->outcome == OUT_PENDING && entry.meter_valid)
        record->meter_assumed = 1;

    memset(&frame, 0, sizeof frame);
    frame.bank            = record->route.bank;
    frame.version         = record->version;
    frame.now             = record->now;
    frame.regulator_valid = entry.regulator_valid;
    frame.regulator       = entry.regulator;
    frame.damp            = entry.damp;
    frame.shaper_queue    = record->queue;
    frame.ingress_port    = record->desc.ingress_port;
    frame.egress_port     = record->desc.egress_port;
    frame.latency_class   = record->route.latency_class;
    frame.length          = record->desc.length;
    frame.t3              = record->desc.rx_time;
    frame.t5              = record->desc.proc_time;
    frame.tag_present     = record->desc.tag_present;
    frame.tag_delay       = record->desc.tag_delay;
    record->regulate_reason =
        cht_regulators_frame(model->regulators, &frame, &record->eligibility, &late);
    if (late)
        cht_select_late(model->select, record->queue);
    message(model, 0, "handle 0x%04x regulator %d/%u damp %d: eligibility %u, verdict %u%s",
            record->desc.handle, entry.regulator_valid, entry.regulator, entry.damp,
            record->eligibility, record->regulate_reason, late ? ", late tag" : "");
    record->key = record->eligibility;
}

static void regulate_upto(cht_model_t *model, const record_t *record)
{
    settle_upto(model, record->seq + 1, 1);
    while (model->regulate_next <= record->seq && model->regulate_next < model->record_count)
        regulate(model, model->records[model->regulate_next++]);
}

int cht_model_eligibility(cht_model_t *model, uint32_t handle, uint32_t *eligibility)
{
    record_t *record = model->last_by_handle[handle & 0xFFFFu];

    *eligibility = 0;
    if (record == NULL)
        return 0;
    regulate_upto(model, record);
    *eligibility = record->eligibility;
    return 1;
}

uint32_t cht_model_regulator_state(cht_model_t *model, int group, unsigned index, int *known)
{
    if (model->record_count)
        regulate_upto(model, model->records[model->record_count - 1]);
    return cht_regulators_state(model->regulators, group, index, known);
}

int cht_model_route(cht_model_t *model, uint32_t handle, int *shaped, unsigned *latency_class)
{
    const record_t *record = model->last_by_handle[handle & 0xFFFFu];

    *shaped        = 0;
    *latency_class = 0;
    if (record == NULL || !record->settled || !record->route_valid)
        return 0;
    *shaped        = record->route.shaped;
    *latency_class = record->route.shaped ? record->route.latency_class : 0;
    return 1;
}

void cht_model_settle(cht_model_t *model)
{
    settle_upto(model, model->record_count, 1);
    if (model->record_count)
        regulate_upto(model, model->records[model->record_count - 1]);
}

uint64_t cht_model_late_count(cht_model_t *model, unsigned shaper_queue)
{
    if (model->record_count)
        regulate_upto(model, model->records[model->record_count - 1]);
    return cht_regulators_late(model->regulators, shaper_queue);
}

/* ==========================================================================
 * Admission intervals
 * ========================================================================== */

typedef struct {
    int64_t low;
    int64_t high;
} range_t;

static void contribution(const cht_model_t *model, const record_t *record, unsigned counter,
                         int *low, int *high)
{
    const counter_map_t *map = &model->counters;
    const cht_desc_in_t *desc = &record->desc;
    unsigned             p    = desc->egress_port;
    unsigned             c    = record->route.traffic_class;
    unsigned             pools = record->pools;
    unsigned             only;

    *low  = 0;
    *high = 0;
    if (!record->admitted)
        return;
    if (counter == map->total) {
        *low = *high = 1;
        return;
    }
    if (desc->stream_valid && counter == map->occupancy + desc->stream) {
        *low = *high = 1;
        return;
    }
    only = 0;
    if (counter == map->class_reserved + p * CHT_NUM_TC + c)
        only = POOL_CLASS;
    else if (counter == map->port_reserved + p)
        only = POOL_PORT;
    else if (counter == map->class_shared + p * CHT_NUM_TC + c || counter == map->shared_used)
        only = POOL_SHARED;
    if (only == 0)
        return;
    *high = (pools & only) != 0;
    *low  = pools == only;
}

static void apply(cht_model_t *model, const record_t *record, int sign)
{
    const counter_map_t *map = &model->counters;
    const cht_desc_in_t *desc = &record->desc;
    unsigned             p    = desc->egress_port;
    unsigned             c    = record->route.traffic_class;
    unsigned             list[6];
    unsigned             count = 0;
    unsigned             i;

    list[count++] = map->total;
    if (desc->stream_valid)
        list[count++] = map->occupancy + desc->stream;
    list[count++] = map->class_reserved + p * CHT_NUM_TC + c;
    list[count++] = map->port_reserved + p;
    list[count++] = map->class_shared + p * CHT_NUM_TC + c;
    list[count++] = map->shared_used;
    for (i = 0; i < count; i++) {
        int low;
        int high;
        contribution(model, record, list[i], &low, &high);
        model->held_min[list[i]] += sign * low;
        model->held_max[list[i]] += sign * high;
    }
}

/* Latest cycle in which the enqueue of a record can have been taken by the
 * queue manager. Enqueues are taken in order, one per slot, so a refusal or
 * read of a later descriptor bounds every earlier one. */
static uint64_t enqueue_bound(const cht_model_t *model, const record_t *record)
{
    uint64_t bound = UINT64_MAX;
    size_t   i;
    size_t   last  = record->seq + BOUND_LOOKAHEAD;

    if (last > model->record_count)
        last = model->record_count;
    for (i = record->seq; i < last; i++) {
        const record_t *later = model->records[i];
        uint64_t        gap   = i > record->seq ? 2 : 0;
        uint64_t        limit = UINT64_MAX;

        if (later->outcome == OUT_READ)
            limit = later->out_cycle - READ_LATENCY_MIN;
        else if (later->outcome == OUT_DISCARD &&
                 (later->reason == CHT_REASON_SHARE || later->reason == CHT_REASON_BUFFER))
            limit = later->out_cycle - REFUSAL_LATENCY_MIN;
        if (limit != UINT64_MAX && limit >= gap && limit - gap < bound)
            bound = limit - gap;
    }
    if (bound == UINT64_MAX)
        bound = model->cycle;
    return bound;
}

/* Held range of one counter at the admission of a record. The free list is
 * applied in read-request order, so the frames freed by then are a prefix
 * of the read requests whose length is known to within the window. */
static range_t held_range(const cht_model_t *model, const record_t *record, unsigned counter,
                          uint64_t enqueue_max)
{
    range_t  range;
    size_t   i;
    size_t   window_end = model->free_next;
    int      known;
    uint32_t latest = time_bound(model, enqueue_max, &known);

    range.low  = model->held_min[counter];
    range.high = model->held_max[counter];

    while (window_end < model->reads.count &&
           model->reads.items[window_end]->out_cycle <= enqueue_max)
        window_end++;
    /* Records are judged in order once every earlier record has its fate,
     * so every frame admitted before this one has been read already and
     * the window never reaches past the reads seen */
    window_end += DEQUEUED_UNREAD_MAX;
    if (window_end > model->reads.count)
        window_end = model->reads.count;
    for (i = model->free_next; i < window_end; i++) {
        const record_t *read = model->reads.items[i];
        int             low;
        int             high;
        if (read->seq >= record->seq || !read->judged)
            continue;
        /* A shaped frame stays held until local time reaches its key */
        if (known && read->route.shaped && cht_time_before(latest, read->key))
            continue;
        contribution(model, read, counter, &low, &high);
        range.low -= low;
    }
    if (range.low < 0)
        range.low = 0;
    return range;
}

static int64_t threshold(int64_t shared_free, unsigned alpha)
{
    int shift = (int)(alpha & 0xFu);

    if (shift >= 8)
        shift -= 16;
    return shift >= 0 ? shared_free << shift : shared_free >> -shift;
}

/* Outcomes allowed by the admission rules over the held ranges, and the
 * pools an admitted frame can have been charged to. The ranges of the
 * counters are treated as independent, so near a threshold the set can be
 * wider than the exact one, never narrower. */
static unsigned admission(cht_model_t *model, const record_t *record, const cht_filter_t *route,
                          const cht_buffer_regs_t *buffer, const cht_buffer_regs_t *sizes,
                          uint64_t enqueue_max, unsigned *pools, int *share_ok)
{
    const counter_map_t *map     = &model->counters;
    const cht_desc_in_t *desc    = &record->desc;
    unsigned             p       = desc->egress_port;
    unsigned             c       = route->traffic_class;
    unsigned             alpha   = (buffer->alpha >> (4 * c)) & 0xFu;
    unsigned             allowed = 0;
    int64_t              limit;
    int64_t              free_low;
    int64_t              free_high;
    range_t              occupancy;
    range_t              class_reserved;
    range_t              port_reserved;
    range_t              class_shared;
    range_t              shared_used;
    range_t              total;
    int                  class_always;
    int                  port_always;
    int                  shared_always;
    unsigned             q;
    unsigned             k;

    *pools    = 0;
    *share_ok = 1;

    /* Rule 1, stream share */
    if (desc->stream_valid && route->share != 0) {
        occupancy = held_range(model, record, map->occupancy + desc->stream, enqueue_max);
        *share_ok = occupancy.low < route->share;
        if (occupancy.high >= route->share)
            allowed |= ALLOW(CHT_REASON_SHARE);
        if (!*share_ok)
            return allowed;
    }

    /* Shared pool size, which follows the minimums with a delay */
    limit = model->build.descriptors;
    for (q = 0; q < model->build.ports; q++)
        limit -= sizes->port_min[q];
    for (k = 0; k < CHT_NUM_TC; k++)
        limit -= (int64_t)model->build.ports * sizes->class_min[k];

    class_reserved = held_range(model, record, map->class_reserved + p * CHT_NUM_TC + c,
                                enqueue_max);
    port_reserved  = held_range(model, record, map->port_reserved + p, enqueue_max);
    class_shared   = held_range(model, record, map->class_shared + p * CHT_NUM_TC + c,
                                enqueue_max);
    shared_used    = held_range(model, record, map->shared_used, enqueue_max);
    total          = held_range(model, record, map->total, enqueue_max);

    free_low  = limit - shared_used.high < 0 ? 0 : limit - shared_used.high;
    free_high = limit - shared_used.low < 0 ? 0 : limit - shared_used.low;

    message(model, 0, "admission of handle 0x%04x: occupancy share %u, class reserve %lld..%lld "
            "of %u, port reserve %lld..%lld of %u, class shared %lld..%lld, shared used "
            "%lld..%lld of %lld, held %lld..%lld", desc->handle, route->share,
            (long long)class_reserved.low, (long long)class_reserved.high, buffer->class_min[c],
            (long long)port_reserved.low, (long long)port_reserved.high, buffer->port_min[p],
            (long long)class_shared.low, (long long)class_shared.high, (long long)shared_used.low,
            (long long)shared_used.high, (long long)limit, (long long)total.low,
            (long long)total.high);

    /* Rules 2 to 4 for an unmarked frame, rule 5 for a marked one */
    if (record->marked) {
        unsigned marked_alpha = (buffer->marked_alpha >> (4 * c)) & 0xFu;

        class_always  = 0;
        port_always   = 0;
        shared_always = class_shared.high < threshold(free_low, marked_alpha);
        if (class_shared.low < threshold(free_high, marked_alpha))
            *pools |= POOL_SHARED;
    } else {
        class_always  = class_reserved.high < buffer->class_min[c];
        port_always   = port_reserved.high < buffer->port_min[p];
        shared_always = class_shared.high < threshold(free_low, alpha);
        if (class_reserved.low < buffer->class_min[c])
            *pools |= POOL_CLASS;
        if (!class_always && port_reserved.low < buffer->port_min[p])
            *pools |= POOL_PORT;
        if (!class_always && !port_always && class_shared.low < threshold(free_high, alpha))
            *pools |= POOL_SHARED;
    }

    /* Rule 6, and the empty free list */
    if (!class_always && !port_always && !shared_always)
        allowed |= ALLOW(CHT_REASON_BUFFER);
    if (*pools && total.high >= model->build.descriptors)
        allowed |= ALLOW(CHT_REASON_BUFFER);
    if (*pools && total.low < model->build.descriptors)
        allowed |= ALLOW_ACCEPT;
    else
        *pools = 0;
    return allowed;
}

/* ==========================================================================
 * Judgement of one descriptor
 * ========================================================================== */

static const char *reason_name(unsigned reason)
{
    static const char *names[] = {"none",   "malformed",     "stream",    "priority",
                                  "oversize", "class map",   "meter",     "nonconforming",
                                  "residence", "share",      "buffer",    "head expiry"};
    return reason < CHT_NUM_REASONS ? names[reason] : "invalid";
}

static void allowed_text(unsigned allowed, char *text, size_t size)
{
    unsigned reason;
    size_t   used = 0;

    text[0] = 0;
    if (allowed & ALLOW_ACCEPT)
        used += (size_t)snprintf(text + used, size - used, "accept ");
    for (reason = 1; reason < CHT_NUM_REASONS; reason++)
        if ((allowed & ALLOW(reason)) && used < size)
            used += (size_t)snprintf(text + used, size - used, "%s ", reason_name(reason));
}

/* Meter verdict of a record checked at enqueue, or -1 */
static int meter_stage(cht_model_t *model, record_t *record, unsigned version)
{
    cht_meter_cfg_t    cfg;
    cht_meter_result_t result;
    unsigned           verdict;

    if (!record->metered || record->hold)
        return -1;
    cht_meter_cfg_at(model->config.meters, record->meter_bank, record->meter, version, &cfg);
    verdict = cht_meter_engine_check(model->meter, &cfg, record->meter,
                                     cht_meter_engine_time(model->meter, record->now,
                                                           record->desc.proc_time),
                                     record->desc.length, &result);
    record->marked = verdict == CHT_VERDICT_MARK;
    message(model, 0, "meter %u handle 0x%04x granule %lld counts %llu %llu %llu %llu verdict %u",
            record->meter, record->desc.handle, (long long)result.granule,
            (unsigned long long)result.count[0], (unsigned long long)result.count[1],
            (unsigned long long)result.count[2], (unsigned long long)result.count[3], verdict);
    return (int)verdict;
}

/* Meter and mode of a record that passes the filter */
static void meter_route(cht_model_t *model, record_t *record, unsigned version)
{
    const cht_config_t *config = &model->config;
    cht_filter_t        route;
    cht_stream_entry_t  entry;

    record->metered = 0;
    record->hold    = 0;
    route           = record->route;
    if (route.reason != CHT_REASON_NONE || !record->desc.stream_valid)
        return;
    cht_config_entry(config, route.bank, record->desc.stream, version, &entry);
    if (!entry.meter_valid)
        return;
    record->metered    = 1;
    record->meter      = entry.meter % model->build.meters;
    record->meter_bank = route.bank;
    cht_meter_cfg_at(config->meters, route.bank, record->meter, version, &record->hold_cfg);
    record->hold          = record->hold_cfg.hold;
    record->meter_verdict = meter_stage(model, record, version);
}

static void judge(cht_model_t *model, record_t *record)
{
    const cht_config_t *config = &model->config;
    unsigned            window = model->apb_window;
    uint64_t            enqueue_max;
    uint64_t            result_max;
    unsigned            first;
    unsigned            limit_first;
    unsigned            bank_last;
    unsigned            last;
    unsigned            bank_version;
    unsigned            version;
    unsigned            choice_bank[VERSIONS_MAX];
    unsigned            choice_version[VERSIONS_MAX];
    unsigned            choices = 0;
    unsigned            choice;
    unsigned            allowed = 0;
    unsigned            pools   = 0;
    int                 share_ok = 0;
    int                 share_checked = 0;
    int                 observed_accept = record->outcome == OUT_READ;
    int                 accepting = 0;
    char                text[160];

    settle_upto(model, record->seq + 1, 1);
    regulate_upto(model, record);

    /* Frees certainly applied before this enqueue was decided */
    while (model->free_next < model->reads.count) {
        record_t *read = model->reads.items[model->free_next];
        if (read->out_cycle + FREE_AFTER_READ_MAX > record->cycle + FILTER_LATENCY_MIN ||
            read->seq >= record->seq)
            break;
        apply(model, read, -1);
        model->free_next++;
    }

    /* Meter stage, decided at the handshake */
    if (record->metered && !record->hold && record->meter_verdict == CHT_VERDICT_DROP) {
        CHECK(model, record->outcome == OUT_DISCARD && record->reason == CHT_REASON_METER,
              "handle 0x%04x (descriptor cycle %llu, meter %u) %s, the model drops it with "
              "reason meter", record->desc.handle, (unsigned long long)record->cycle,
              record->meter, record->outcome == OUT_READ ? "was read" : "was discarded otherwise");
        record->judged = 1;
        return;
    }

    enqueue_max = enqueue_bound(model, record);
    result_max  = record->outcome == OUT_DISCARD && record->reason < CHT_REASON_METER
                      ? record->out_cycle
                      : enqueue_max;

    /* Writes completed before the descriptor was taken apply to it, and
     * writes completed within the APB window after it may */
    first     = cht_config_at(config, record->cycle ? record->cycle - 1 : 0);
    bank_last = cht_config_at(config, record->cycle + window);
    last      = cht_config_at(config, result_max + window);
    if (bank_last - first >= VERSIONS_MAX)
        bank_last = first + VERSIONS_MAX - 1;
    if (last - first >= VERSIONS_MAX)
        last = first + VERSIONS_MAX - 1;

    /* The shared pool size follows a change of a minimum within
     * 2 * (ports + 8) + 2 cycles */
    limit_first = cht_config_at(config, record->cycle + FILTER_LATENCY_MIN + 1 >
                                                 2 * (model->build.ports + CHT_NUM_TC) + 3
                                             ? record->cycle + FILTER_LATENCY_MIN + 1 -
                                                   2 * (model->build.ports + CHT_NUM_TC) - 3
                                             : 0);
    if (limit_first > first)
        limit_first = first;
    if (first - limit_first >= VERSIONS_MAX)
        limit_first = first - VERSIONS_MAX + 1;
    if (last > first)
        model->ambiguous++;

    /* The bank is sampled at the handshake. A descriptor taken during a swap
     * write has the bank its verdict shows, or either one while none does,
     * and one taken before the write started has the old bank. */
    if (record->swap) {
        const swap_t *swap = &model->swaps[record->swap - 1];

        choice_bank[choices]      = record->bank_known ? record->bank : swap->old_bank;
        choice_version[choices++] = first;
        if (!record->bank_known && swap->applied) {
            choice_bank[choices]      = swap->old_bank ^ 1u;
            choice_version[choices++] = first;
        }
    } else {
        for (bank_version = first; bank_version <= bank_last; bank_version++) {
            if (swap_after(model, bank_version, record))
                break;
            choice_bank[choices]      = cht_config_csr(config, bank_version)->active_bank;
            choice_version[choices++] = bank_version;
        }
    }

    /* The stream entry and port registers are sampled at the lookup and the
     * thresholds one cycle into admission, each no earlier than the one
     * before */
    for (choice = 0; choice < choices; choice++) {
        for (version = choice_version[choice]; version <= last; version++) {
            cht_filter_t route;
            unsigned     threshold_version;

            cht_config_filter_bank(config, &model->build, &record->desc, choice_bank[choice],
                                   version, &route);
            if (route.reason != CHT_REASON_NONE) {
                allowed |= ALLOW(route.reason);
                continue;
            }
            if (route.shaped && record->regulate_reason != CHT_REASON_NONE) {
                allowed |= ALLOW(record->regulate_reason);
                continue;
            }
            for (threshold_version = version; threshold_version <= last; threshold_version++) {
                const cht_csr_t *csr = cht_config_csr(config, threshold_version);
                unsigned         candidate_pools    = 0;
                int              candidate_share_ok = 0;
                unsigned         result = 0;
                unsigned         size_version;

                for (size_version = limit_first; size_version <= threshold_version;
                     size_version++) {
                    const cht_csr_t *sizes = cht_config_csr(config, size_version);
                    unsigned         size_pools;
                    int              size_share_ok;
                    unsigned         size_result;

                    size_result = admission(model, record, &route, &csr->buffer[route.bank],
                                            &sizes->buffer[route.bank], enqueue_max,
                                            &size_pools, &size_share_ok);
                    if (size_version == limit_first) {
                        candidate_pools    = size_pools;
                        candidate_share_ok = size_share_ok;
                    } else {
                        candidate_pools |= size_pools;
                        candidate_share_ok |= size_share_ok;
                    }
                    result |= size_result;
                }
                allowed |= result;
                if (!(result & ALLOW_ACCEPT) || !observed_accept)
                    continue;

                /* The counters of an admitted frame follow the first route
                 * that admits it */
                if (!accepting) {
                    accepting = 1;
                    if (!record->route_valid ||
                        route.traffic_class != record->route.traffic_class ||
                        route.shaped != record->route.shaped)
                        set_route(model, record, &route);
                    record->route.share = route.share;
                }
                if (route.traffic_class == record->route.traffic_class)
                    pools |= candidate_pools;
                if (record->desc.stream_valid && route.share != 0) {
                    share_checked = 1;
                    share_ok |= candidate_share_ok;
                }
            }
        }
    }

    /* An expired held head was admitted and then discarded */
    if (record->hold && (allowed & ALLOW_ACCEPT))
        allowed |= ALLOW(CHT_REASON_HEAD_EXPIRY);
    allowed_text(allowed, text, sizeof text);
    if (allowed & (allowed - 1))
        model->two_outcome++;
    if (observed_accept) {
        CHECK(model, allowed & ALLOW_ACCEPT,
              "handle 0x%04x (descriptor cycle %llu) was read but the model allows only: %s",
              record->desc.handle, (unsigned long long)record->cycle, text);
        if (share_checked)
            CHECK(model, share_ok,
                  "stream %u above its share %u at the admission of handle 0x%04x",
                  record->desc.stream, record->route.share, record->desc.handle);
        record->admitted = 1;
        /* A frame the model would refuse is still charged somewhere */
        record->pools    = pools ? pools : POOL_CLASS | POOL_PORT | POOL_SHARED;
        apply(model, record, +1);
    } else {
        CHECK(model, allowed & ALLOW(record->reason),
              "handle 0x%04x (descriptor cycle %llu) discarded with reason %u (%s) but the model "
              "allows only: %s", record->desc.handle, (unsigned long long)record->cycle,
              record->reason, reason_name(record->reason), text);
    }
    record->judged = 1;
}

/* Descriptors are judged in order once their fate is known and no later
 * APB write can still have applied to them */
static void judge_ready(cht_model_t *model, int final)
{
    while (model->judge_next < model->record_count) {
        record_t *record = model->records[model->judge_next];
        if (record->outcome == OUT_PENDING)
            return;
        if (!final && model->cycle < record->out_cycle + model->apb_window)
            return;
        judge(model, record);
        model->judge_next++;
    }
}

/* ==========================================================================
 * Queue order
 * ========================================================================== */

/* Earlier records of the queue that are still waiting can only be frames
 * that will be discarded */
static void take_in_order(cht_model_t *model, list_t *list, record_t *record, const char *kind)
{
    size_t i;
    int    found = 0;

    for (i = list->head; i < list->count; i++) {
        record_t *earlier = list->items[i];
        if (earlier == record) {
            found = 1;
            break;
        }
        if (earlier != NULL && earlier->outcome == OUT_PENDING && !earlier->must_discard) {
            earlier->must_discard = 1;
            message(model, 0, "handle 0x%04x read ahead of handle 0x%04x of its %s, which must "
                    "therefore be discarded", record->desc.handle, earlier->desc.handle, kind);
        }
    }
    if (found)
        list->items[i] = NULL;
    while (list->head < list->count &&
           (list->items[list->head] == NULL || list->items[list->head]->outcome != OUT_PENDING))
        list->head++;
}

static void drop_from_queue(list_t *list)
{
    while (list->head < list->count &&
           (list->items[list->head] == NULL || list->items[list->head]->outcome != OUT_PENDING))
        list->head++;
}

/* ==========================================================================
 * Strict priority
 * ========================================================================== */

/* Margin for the cycle of a release, which the scoreboard estimates from
 * simulation time */
#define RELEASE_MARGIN 2

/* A read of class c on port p is a priority fault when a higher class of p
 * certainly showed a head in every cycle in which the dequeue can have been
 * selected. The selection came after the acceptance of the previous dequeue,
 * which came no earlier than the read request four places before it, and
 * at least 4 cycles before its own read request. Only released frames serve
 * as witnesses, because their append cycle is seen on the release probe. */
static void check_priority(cht_model_t *model, const record_t *record, uint64_t cycle)
{
    unsigned port = record->desc.egress_port;
    unsigned level;
    uint64_t select_first = 0;

    if (!record->route_valid || port >= model->build.ports)
        return;
    if (model->reads.count >= 5)
        select_first = model->reads.items[model->reads.count - 5]->out_cycle + 1;
    if (record->route.shaped && record->released && record->append_cycle + 1 > select_first)
        select_first = record->append_cycle + 1;
    if (cycle < 4 || select_first > cycle - 4)
        return;

    for (level = record->route.traffic_class + 1; level < CHT_NUM_TC; level++) {
        unsigned  tq   = port * CHT_NUM_TC + level;
        list_t   *list = &model->appended[tq];
        record_t *head;

        /* Each channel chooses among its own classes, and the express
         * channel goes first whatever the classes (section 13.4) */
        if (cht_select_channels(model->select, port, level, select_first ? select_first - 1 : 0,
                                cycle - 4) != 1u << record->channel)
            continue;

        while (list->head < list->count && list->items[list->head]->outcome == OUT_READ)
            list->head++;
        if (list->head >= list->count)
            continue;
        head = list->items[list->head];
        model->contested++;
        if (head->append_cycle + 1 + RELEASE_MARGIN > select_first)
            continue;
        if (model->last_read[tq] + 1 + RELEASE_MARGIN > select_first)
            continue;
        model->checks++;
        message(model, 1, "handle 0x%04x of class %u read on port %u in cycle %llu while handle "
                "0x%04x of class %u waited since cycle %llu", record->desc.handle,
                record->route.traffic_class, port, (unsigned long long)cycle, head->desc.handle,
                level, (unsigned long long)head->append_cycle);
        return;
    }
    model->checks++;
}

/* ==========================================================================
 * Discards and read requests
 * ========================================================================== */

void cht_model_discard(cht_model_t *model, uint32_t handle, int stream_valid, uint32_t stream,
                       uint32_t reason, uint64_t cycle)
{
    record_t *record = model->pending_by_handle[handle & 0xFFFFu];

    advance(model, cycle);
    CHECK(model, record != NULL, "discard of handle 0x%04x (reason %u) in cycle %llu matches no "
          "waiting descriptor", handle, reason, (unsigned long long)cycle);
    if (record == NULL)
        return;
    model->pending_by_handle[handle & 0xFFFFu] = NULL;
    bank_from_verdict(model, record, 0, reason);
    settle_upto(model, record->seq + 1, 1);
    if (record->swap && reason > CHT_REASON_CLASS_MAP)
        model->window_counts[CHT_WINDOW_LATER_DISCARD]++;
    CHECK(model, stream_valid == record->desc.stream_valid &&
                     (!stream_valid || stream == record->desc.stream),
          "discard of handle 0x%04x carries stream %d/%u, descriptor had %d/%u", handle,
          stream_valid, stream, record->desc.stream_valid, record->desc.stream);
    CHECK(model, reason != CHT_REASON_NONE && reason < CHT_NUM_REASONS,
          "discard of handle 0x%04x with reason code %u", handle, reason);
    CHECK(model, !(record->meter_assumed && reason == CHT_REASON_METER),
          "meter discard of handle 0x%04x came after the eligibility of a later frame had to "
          "be predicted on the assumption that it passed its meter", handle);
    record->outcome   = OUT_DISCARD;
    record->reason    = reason < CHT_NUM_REASONS ? reason : (uint32_t)CHT_REASON_NONE;
    if (reason != CHT_REASON_NONE && reason < CHT_NUM_REASONS)
        event_add(&model->drop_log[reason], cycle);
    record->out_cycle = cycle;
    model->discards[record->reason]++;
    if (record->reason == CHT_REASON_HEAD_EXPIRY && record->hold && record->route_valid &&
        record->route.shaped)
        hold_expiry(model, record,
                    model->seen_count ? model->seen_time[model->seen_count - 1] : record->now);
    select_fate(model, record);
    if (record->route_valid) {
        if (record->route.shaped) {
            drop_from_queue(&model->shaper[record->queue]);
            drop_from_queue(&model->releases[record->queue]);
        } else {
            drop_from_queue(&model->transmission[record->queue]);
        }
    }
    judge_ready(model, 0);
    settle_aged(model);
}

/* A descriptor taken within the APB window before a write of a port
 * register or a swap without its setup phase reported can see the new
 * value. A read of one that the model's own version discards takes the
 * first route that passes within the window, so that its statistics follow
 * the route it took. It was never placed in a transmission queue of the
 * model, so its order is not checked. */
static int route_for_read(cht_model_t *model, record_t *record)
{
    unsigned first = cht_config_at(&model->config, record->cycle ? record->cycle - 1 : 0);
    unsigned last  = cht_config_at(&model->config, record->cycle + model->apb_window);
    unsigned version;

    for (version = first; version <= last && !record->route_valid; version++) {
        cht_filter_t route;

        cht_config_filter(&model->config, &model->build, &record->desc, version, version, &route);
        if (route.reason == CHT_REASON_NONE && !route.shaped)
            set_route(model, record, &route);
    }
    return record->route_valid;
}

/* A port is offered only while its byte limit, read in the cycle before the
 * selection, is above the outstanding count, so a limit of 0 never lets it
 * be offered (section 10.2). The selection lies between select_first and 4
 * cycles before the read request. A write is in force from the APB window
 * before its reported completion at the earliest, and it completes after
 * the read request can have been seen, so the check waits for it. */
static void judge_limit(cht_model_t *model, const limit_check_t *check)
{
    unsigned first   = cht_config_at(&model->config, check->earliest);
    unsigned last    = cht_config_at(&model->config, check->latest + model->apb_window);
    unsigned version;
    int      open    = 0;

    for (version = first; version <= last && !open; version++)
        open = cht_config_csr(&model->config, version)->port[check->port].byte_limit != 0;
    CHECK(model, open, "handle 0x%04x read on port %u in cycle %llu, but the port's byte limit "
          "was 0 from cycle %llu, before its earliest selection, to its read request",
          check->handle, check->port, (unsigned long long)check->read,
          (unsigned long long)check->earliest);
}

static void judge_limits(cht_model_t *model, int final)
{
    size_t kept = 0;
    size_t i;

    for (i = 0; i < model->limit_count; i++) {
        limit_check_t *check = &model->limit_checks[i];
        if (final || check->latest + model->apb_window < model->cycle)
            judge_limit(model, check);
        else
            model->limit_checks[kept++] = *check;
    }
    model->limit_count = kept;
}

static void check_byte_limit(cht_model_t *model, const record_t *record, uint32_t port)
{
    limit_check_t check;

    if (port >= model->build.ports)
        return;
    check.handle   = record->desc.handle;
    check.port     = port;
    check.earliest = record->select_first ? record->select_first - 1 : 0;
    check.latest   = record->out_cycle >= 4 ? record->out_cycle - 4 : 0;
    check.read     = record->out_cycle;
    if (check.latest < check.earliest)
        check.latest = check.earliest;
    if (model->limit_count == model->limit_capacity) {
        model->limit_capacity = model->limit_capacity ? 2 * model->limit_capacity : 256;
        model->limit_checks   = (limit_check_t *)realloc(
            model->limit_checks, model->limit_capacity * sizeof(limit_check_t));
    }
    model->limit_checks[model->limit_count++] = check;
}

/* The class was selected on the channel of its preemptable bit in the bank
 * active at the selection, which lies between select_first and 4 cycles
 * before the read request */
static void check_channel(cht_model_t *model, const record_t *record, unsigned port,
                          unsigned channel)
{
    unsigned allowed;
    uint64_t latest = record->out_cycle >= 4 ? record->out_cycle - 4 : 0;
    uint64_t first  = record->select_first ? record->select_first - 1 : 0;

    model->channel_counts[channel ? CHT_CHANNEL_READS_PREEMPT : CHT_CHANNEL_READS_EXPRESS]++;
    if (!record->route_valid || port >= model->build.ports)
        return;
    allowed = cht_select_channels(model->select, port, record->route.traffic_class, first,
                                  latest < first ? first : latest);
    if (allowed == 3u)
        model->channel_counts[CHT_CHANNEL_EITHER]++;
    CHECK(model, (allowed >> channel) & 1u, "handle 0x%04x of class %u read on channel %u of "
          "port %u, but the class was %s in every bank active from cycle %llu to %llu",
          record->desc.handle, record->route.traffic_class, channel, port,
          channel ? "express" : "preemptable", (unsigned long long)first,
          (unsigned long long)latest);
}

void cht_model_read_request(cht_model_t *model, uint32_t port, uint32_t handle,
                            uint32_t length, uint64_t cycle, uint32_t now)
{
    cht_model_read_request_channel(model, port, 0, handle, length, cycle, now);
}

void cht_model_read_request_channel(cht_model_t *model, uint32_t port, uint32_t channel,
                                    uint32_t handle, uint32_t length, uint64_t cycle,
                                    uint32_t now)
{
    record_t *record = model->pending_by_handle[handle & 0xFFFFu];
    int       late_route;

    advance(model, cycle);
    CHECK(model, record != NULL, "read request for handle 0x%04x in cycle %llu matches no "
          "waiting descriptor", handle, (unsigned long long)cycle);
    if (record == NULL)
        return;
    model->pending_by_handle[handle & 0xFFFFu] = NULL;
    bank_from_verdict(model, record, 1, 0);
    settle_upto(model, record->seq + 1, 1);
    model->read_count++;
    record->outcome   = OUT_READ;
    record->out_cycle = cycle;
    record->out_now   = now;
    record->channel   = channel & 1u;
    time_seen(model, cycle, now);

    CHECK(model, channel < CHT_CHANNELS, "read request for handle 0x%04x names channel %u",
          handle, channel);

    CHECK(model, port == record->desc.egress_port,
          "read request for handle 0x%04x names port %u, descriptor egress port %u", handle, port,
          record->desc.egress_port);
    CHECK(model, length == record->desc.length,
          "read request for handle 0x%04x has length %u, descriptor length %u", handle, length,
          record->desc.length);
    CHECK(model, !record->must_discard,
          "handle 0x%04x read after a later frame of its queue was read", handle);

    late_route = !record->route_valid && !record->swap && route_for_read(model, record);
    if (record->swap && record->route_valid && record->route.shaped)
        model->window_counts[record->bank == model->swaps[record->swap - 1].old_bank
                                 ? CHT_WINDOW_READ_OLD
                                 : CHT_WINDOW_READ_NEW]++;
    if (record->route_valid && !late_route) {
        if (record->route.shaped) {
            regulate_upto(model, record);
            take_in_order(model, &model->shaper[record->queue], record, "shaper queue");
            CHECK(model, cht_time_reached(now, record->key),
                  "handle 0x%04x read at time %u before its release key %u", handle, now,
                  record->key);
            if (model->release_probe)
                CHECK(model, record->released,
                      "handle 0x%04x read without a release of shaper queue %u", handle,
                      record->queue);
        } else {
            take_in_order(model, &model->transmission[record->queue], record,
                          "transmission queue");
        }
    }

    record->select_first = record->cycle;
    if (model->reads.count >= 5 &&
        model->reads.items[model->reads.count - 5]->out_cycle + 1 > record->select_first)
        record->select_first = model->reads.items[model->reads.count - 5]->out_cycle + 1;
    check_priority(model, record, cycle);
    check_byte_limit(model, record, port);
    check_channel(model, record, port, record->channel);
    select_fate(model, record);
    if (record->route_valid && port < model->build.ports) {
        model->last_read[port * CHT_NUM_TC + record->route.traffic_class] = cycle;
        list_push(&model->class_out[port * CHT_NUM_TC + record->route.traffic_class], record);
        record->class_listed = 1;
    }
    list_push(&model->reads, record);
    if (port < CHT_MAX_PORTS)
        list_push(&model->port_out[port][record->channel], record);
    model->data_by_handle[handle & 0xFFFFu] = record;
    judge_ready(model, 0);
    settle_aged(model);
}

static void hold_cfg_now(cht_model_t *model, const record_t *record, cht_meter_cfg_t *cfg)
{
    const cht_csr_t *csr = cht_config_csr(&model->config, cht_config_latest(&model->config));

    cht_meter_cfg_at(model->config.meters, csr->active_bank, record->meter,
                     cht_config_latest(&model->config), cfg);
}

static uint32_t hold_deadline(const record_t *record)
{
    return record->desc.proc_time + record->hold_cfg.hold_limit;
}

/* Oldest held frame of a shaper queue that has not passed. Only the head of
 * a queue is checked, and a frame ahead of it that has passed or that has
 * check = 0 was popped and can wait in the staging set while its successor
 * is checked. */
static record_t *queue_head(cht_model_t *model, unsigned sq)
{
    list_t *list = &model->releases[sq];
    size_t  i;

    for (i = list->head; i < list->count; i++) {
        record_t *record = list->items[i];
        if (record == NULL || record->released || record->outcome == OUT_DISCARD ||
            !record->hold || record->hold_passed)
            continue;
        regulate_upto(model, record);
        if (record->regulate_reason != CHT_REASON_NONE && record->outcome == OUT_PENDING)
            continue;
        return record;
    }
    return NULL;
}

/* A head check seen on the probe. Its time is the later of the slot key
 * and local time in the routing cycle, which lies from 2 cycles after the
 * answer that set the key (the descriptor, for the first check) to the
 * cycle before the request was first presented. The meter is replayed at
 * the time seen, with the bank active now. */
void cht_model_head_check(cht_model_t *model, uint32_t sq, uint32_t meter, uint32_t length,
                          uint32_t time, uint32_t now_before, uint32_t floor, int floor_known,
                          uint64_t cycle)
{
    record_t          *record;
    cht_meter_cfg_t    cfg;
    cht_meter_result_t result;
    uint32_t           key;
    uint32_t           lower;
    unsigned           verdict;

    advance(model, cycle);
    settle_aged(model);
    model->held_counts[CHT_HELD_CHECKS]++;
    if (sq >= shaper_queues(&model->build)) {
        CHECK(model, 0, "head check of shaper queue %u out of range", sq);
        return;
    }
    record = queue_head(model, sq);
    CHECK(model, record != NULL, "head check of shaper queue %u at time %u, which holds no "
          "held frame in the model", sq, time);
    if (record == NULL)
        return;
    CHECK(model, !record->check_open, "second head check of handle 0x%04x at time %u while its "
          "check at %u is unanswered", record->desc.handle, time, record->check_time);
    CHECK(model, meter == record->meter && length == record->desc.length,
          "head check of shaper queue %u names meter %u and length %u, its head handle 0x%04x "
          "has meter %u and length %u", sq, meter, length, record->desc.handle, record->meter,
          record->desc.length);

    key   = record->hold_checks ? record->hold_key : record->eligibility;
    lower = record->hold_checks && floor_known ? floor : record->now;
    CHECK(model, cht_time_before(time, hold_deadline(record)),
          "head check of handle 0x%04x dated %u, at or after its deadline %u",
          record->desc.handle, time, hold_deadline(record));
    if (time != key) {
        model->held_counts[CHT_HELD_LAGGING]++;
        CHECK(model, cht_time_before(key, time) && cht_time_before(key, now_before) &&
                         !cht_time_before(now_before, time) && !cht_time_before(time, lower),
              "head check of handle 0x%04x dated %u for slot key %u, but only the key or a "
              "later local time from %u to %u is allowed", record->desc.handle, time, key,
              lower, now_before);
    }

    hold_cfg_now(model, record, &cfg);
    verdict = cht_meter_engine_check(model->meter, &cfg, record->meter,
                                     cht_meter_engine_time(model->meter, now_before, time),
                                     record->desc.length, &result);
    record->hold_key      = key;
    record->hold_checks++;
    record->check_open    = 1;
    record->check_time    = time;
    record->expect_pass   = verdict != CHT_VERDICT_DROP;
    record->expect_mark   = verdict == CHT_VERDICT_MARK;
    record->expect_next   = result.next_key;
    model->open_check[sq] = record;
}

void cht_model_head_answer(cht_model_t *model, uint32_t sq, int pass, int mark,
                           uint32_t next_key, uint64_t cycle)
{
    record_t *record = sq < shaper_queues(&model->build) ? model->open_check[sq] : NULL;

    advance(model, cycle);
    CHECK(model, record != NULL, "head check answer for shaper queue %u without an open check",
          sq);
    if (record == NULL)
        return;
    model->open_check[sq] = NULL;
    record->check_open    = 0;
    CHECK(model, pass == record->expect_pass && (!pass || mark == record->expect_mark) &&
                     (pass || next_key == record->expect_next),
          "head check of handle 0x%04x at %u answered pass %d mark %d next key %u, the model "
          "gives pass %d mark %d next key %u", record->desc.handle, record->check_time, pass,
          mark, next_key, record->expect_pass, record->expect_mark, record->expect_next);
    if (pass) {
        record->hold_passed  = 1;
        record->check_marked = mark;
    } else {
        record->hold_key = next_key;
        cht_select_recheck(model->select, record->queue, 1);
    }
}

/* A held head leaves with the slot key of its passing check, which lies
 * before its deadline */
static void hold_release(cht_model_t *model, record_t *record, uint32_t t1)
{
    model->held_counts[CHT_HELD_RELEASED]++;
    CHECK(model, record->hold_passed, "held handle 0x%04x released with key %u, but no head "
          "check of it has passed", record->desc.handle, t1);
    CHECK(model, t1 == record->hold_key, "held handle 0x%04x released with key %u, but its "
          "check passed at slot key %u", record->desc.handle, t1, record->hold_key);
    CHECK(model, cht_time_before(t1, hold_deadline(record)), "held handle 0x%04x released with "
          "key %u, at or after its deadline %u", record->desc.handle, t1, hold_deadline(record));
    record->key = t1;
}

/* An expired head was routed when local time or its key had reached its
 * deadline, or its pass was popped once local time had. A key is due at
 * most one look-ahead ahead of local time. */
static void hold_expiry(cht_model_t *model, record_t *record, uint32_t now)
{
    const cht_csr_t *csr      = cht_config_csr(&model->config, cht_config_latest(&model->config));
    unsigned         prescale = csr->prescale ? csr->prescale : 1u;
    uint32_t         deadline = hold_deadline(record);
    uint32_t         key      = record->hold_checks ? record->hold_key : record->eligibility;
    uint32_t         ahead    = (64u + prescale - 1u) / prescale;

    model->held_counts[CHT_HELD_EXPIRED]++;
    CHECK(model, !record->check_open, "held handle 0x%04x discarded for head expiry while its "
          "check at %u is unanswered", record->desc.handle, record->check_time);
    if (record->hold_passed || cht_time_before(key, deadline))
        CHECK(model, !cht_time_before(now, deadline), "held handle 0x%04x discarded for head "
              "expiry at local time %u, before its deadline %u, with slot key %u%s",
              record->desc.handle, now, deadline, key,
              record->hold_passed ? " after a passing check" : "");
    else
        CHECK(model, !cht_time_before(now + ahead, deadline), "held handle 0x%04x discarded "
              "for head expiry at local time %u, more than one look-ahead before its "
              "deadline %u", record->desc.handle, now, deadline);
}

/* Slot j (32 for the running sum) of a meter's ring as a read in granule e
 * sees it, with the bank active now. Only the low 32 - k bits of e are
 * given, so it is placed next to local time. */
uint64_t cht_model_meter_slot(cht_model_t *model, unsigned meter, uint32_t granule,
                              uint32_t now, unsigned slot)
{
    const cht_csr_t *csr = cht_config_csr(&model->config, cht_config_latest(&model->config));
    cht_meter_cfg_t  cfg;
    uint64_t         slots[CHT_METER_RING];
    uint64_t         sum;
    int64_t          seen;
    unsigned         k;

    meter %= model->build.meters;
    cht_meter_cfg_at(model->config.meters, csr->active_bank, meter,
                     cht_config_latest(&model->config), &cfg);
    k = cfg.granule_shift > 25 ? 25 : cfg.granule_shift;
    cht_meter_engine_view(model->meter, &cfg, meter,
                          cht_meter_engine_time(model->meter, now, granule << k), slots, &sum,
                          &seen);
    return slot < CHT_METER_RING ? slots[slot] : sum;
}

uint64_t cht_model_held_count(const cht_model_t *model, unsigned which)
{
    return which < CHT_HELD_COUNTS ? model->held_counts[which] : 0;
}

void cht_model_time(cht_model_t *model, uint64_t cycle, uint32_t now)
{
    advance(model, cycle);
    time_seen(model, cycle, now);
}

/* Local time sampled in consecutive cycles against the prescaler rule
 * (sections 2.2 and 2.3), starting from the PRESCALE value in force */
void cht_model_time_base_start(cht_model_t *model)
{
    const cht_csr_t *csr = cht_config_csr(&model->config, cht_config_latest(&model->config));

    cht_time_base_start(model->time_base, csr->prescale);
}

void cht_model_prescale_write(cht_model_t *model, unsigned value, uint64_t first, uint64_t last)
{
    CHECK(model, cht_time_base_write(model->time_base, value, first, last), "%s",
          cht_time_base_text(model->time_base));
}

void cht_model_time_base_sample(cht_model_t *model, uint64_t cycle, uint32_t now)
{
    if (!cht_time_base_sample(model->time_base, cycle, now))
        CHECK(model, 0, "%s", cht_time_base_text(model->time_base));
}

void cht_model_time_base_stop(cht_model_t *model)
{
    CHECK(model, cht_time_base_stop(model->time_base), "%s",
          cht_time_base_text(model->time_base));
    model->checks += cht_time_base_steps(model->time_base);
}

int cht_model_prescale_applied(const cht_model_t *model, unsigned k, uint64_t *first,
                               uint64_t *last)
{
    return cht_time_base_applied(model->time_base, k, first, last);
}

void cht_model_release_seen(cht_model_t *model, uint32_t sq, uint32_t t1, uint32_t now,
                            uint64_t cycle)
{
    list_t *list;
    size_t  i;
    int     attempt;

    advance(model, cycle);
    settle_aged(model);
    model->release_probe = 1;
    model->releases_seen++;
    CHECK(model, sq < shaper_queues(&model->build), "release of shaper queue %u out of range", sq);
    if (sq >= shaper_queues(&model->build))
        return;
    CHECK(model, cht_time_reached(now, t1), "release of shaper queue %u at time %u before its "
          "key %u", sq, now, t1);

    /* A frame taken in the last few cycles is settled only when no other
     * frame matches */
    list = &model->releases[sq];
    for (attempt = 0; attempt < 2; attempt++) {
        for (i = list->head; i < list->count; i++) {
            record_t *record = list->items[i];
            if (record == NULL || record->released || record->outcome == OUT_DISCARD)
                continue;
            regulate_upto(model, record);
            if (record->regulate_reason != CHT_REASON_NONE && record->outcome == OUT_PENDING)
                continue;
            if (record->key == t1 || (record->hold && !cht_time_before(t1, record->key))) {
                if (record->hold)
                    hold_release(model, record, t1);
                if (record->swap)
                    model->window_counts[CHT_WINDOW_RELEASED]++;
                record->released     = 1;
                record->append_cycle = cycle;
                list->items[i]       = NULL;
                list_push(&model->appended[record->desc.egress_port * CHT_NUM_TC +
                                           record->route.traffic_class],
                          record);
                break;
            }
            if (record->outcome == OUT_PENDING) {
                record->must_discard = 1;
                continue;
            }
            CHECK(model, 0, "release of shaper queue %u with t1 %u, but handle 0x%04x with "
                  "eligibility %u is the oldest admitted frame", sq, t1, record->desc.handle,
                  record->eligibility);
            return;
        }
        if (i < list->count || model->settle_next == model->record_count)
            break;
        settle_upto(model, model->record_count, 1);
    }
    model->checks++;
    if (i == list->count)
        message(model, 1, "release of shaper queue %u with t1 %u matches no waiting frame", sq,
                t1);
    while (list->head < list->count && list->items[list->head] == NULL)
        list->head++;
}

/* ==========================================================================
 * Frame data
 * ========================================================================== */

void cht_model_frame_data(cht_model_t *model, uint32_t port, uint32_t handle,
                          const uint8_t *bytes, unsigned length, int read_error)
{
    record_t *record = model->data_by_handle[handle & 0xFFFFu];

    if (record == NULL)
        record = model->pending_by_handle[handle & 0xFFFFu];
    CHECK(model, record != NULL, "frame data for handle 0x%04x on port %u matches no frame",
          handle, port);
    if (record == NULL)
        return;
    if (model->data_by_handle[handle & 0xFFFFu] == record)
        model->data_by_handle[handle & 0xFFFFu] = NULL;
    CHECK(model, port == record->desc.egress_port,
          "frame data for handle 0x%04x sent on port %u, egress port %u", handle, port,
          record->desc.egress_port);
    free(record->data);
    record->data = (uint8_t *)malloc(length ? length : 1);
    memcpy(record->data, bytes, length);
    record->data_length = length;
    record->read_error  = read_error;
    record->has_data    = 1;
}

static unsigned load_delay(const uint8_t *bytes, unsigned length)
{
    if (length < CHT_TAG_OFFSET + CHT_TAG_BYTES)
        return 0;
    return (unsigned)bytes[16] << 24 | (unsigned)bytes[17] << 16 | (unsigned)bytes[18] << 8 |
           bytes[19];
}

/* The edit mode writes that can have been in force when a frame was
 * selected. The selection follows the descriptor and the acceptance of the
 * previous dequeue, which follows the read request five places earlier in
 * read-request order, and it comes at least 4 cycles before its own read
 * request. A write was executed in the core no earlier than
 * the APB window before its reported completion and no later than that
 * completion. */
static void mode_window(const cht_model_t *model, const record_t *record, unsigned port,
                        unsigned *low, unsigned *high)
{
    const cht_mode_history_t *history = &model->config.modes[port];
    uint64_t                  earliest = record->select_first;
    uint64_t                  latest   = record->out_cycle >= 4 ? record->out_cycle - 4 : 0;
    unsigned                  k;

    *low  = 0;
    *high = 0;
    for (k = 1; k < history->count; k++) {
        if (history->items[k].cycle + MODE_SETTLE <= earliest)
            *low = k;
        if (history->items[k].cycle <= latest + model->apb_window)
            *high = k;
    }
}

/* t1 of the delay tag that the frame would carry in insert mode */
static uint32_t insert_t1(const record_t *record, const uint8_t *bytes, unsigned length,
                          uint32_t t2)
{
    uint32_t delay;

    if (record->route.shaped || length < CHT_TAG_OFFSET + CHT_TAG_BYTES)
        return record->key;
    delay = load_delay(bytes, length);
    return delay == 0xFFFFFFFFu ? record->now : t2 - delay;
}

/* Tag t1 possible for the frame */
static int insert_tag_fits(const record_t *record, const uint8_t *bytes, unsigned length,
                           uint32_t t2)
{
    uint32_t delay;
    uint32_t seen;

    if (length < CHT_TAG_OFFSET + CHT_TAG_BYTES)
        return 1;
    delay = load_delay(bytes, length);
    seen  = t2 - delay;
    if (delay == 0xFFFFFFFFu)
        return 1;
    if (record->route.shaped)
        return seen == record->key;
    return !cht_time_before(seen, record->now) && !cht_time_before(record->out_now, seen);
}

static void check_insert_tag(cht_model_t *model, const record_t *record, const uint8_t *bytes,
                             unsigned length, uint32_t t2)
{
    uint32_t delay;
    uint32_t seen;

    if (length < CHT_TAG_OFFSET + CHT_TAG_BYTES)
        return;
    delay = load_delay(bytes, length);
    seen  = t2 - delay;
    if (record->route.shaped) {
        CHECK(model, delay == 0xFFFFFFFFu || !cht_time_before(seen, record->key),
              "handle 0x%04x released early: tag gives t1 = %u, release key %u",
              record->desc.handle, seen, record->key);
        CHECK(model, delay == 0xFFFFFFFFu || seen == record->key,
              "handle 0x%04x tag gives t1 = %u, release key %u", record->desc.handle, seen,
              record->key);
    } else if (delay != 0xFFFFFFFFu) {
        CHECK(model, !cht_time_before(seen, record->now) &&
                         !cht_time_before(record->out_now, seen),
              "unshaped handle 0x%04x tag gives t1 = %u, outside its descriptor time %u "
              "and read time %u", record->desc.handle, seen, record->now, record->out_now);
    }
}

/* Frames of one class never pass each other on the wire. Within a channel
 * the channel order keeps them, and a class moved to the other channel
 * waits until the last beat of its frames on the old one (section 13.4). */
static void check_class_order(cht_model_t *model, const record_t *record, unsigned port)
{
    list_t *list;
    size_t  i;

    if (!record->class_listed)
        return;
    list = &model->class_out[port * CHT_NUM_TC + record->route.traffic_class];
    for (i = list->head; i < list->count && list->items[i] != record; i++) {
        const record_t *earlier = list->items[i];
        if (!earlier->delivered) {
            message(model, 1, "handle 0x%04x of class %u on channel %u of port %u reached the "
                    "MAC before handle 0x%04x of its class on channel %u, read earlier",
                    record->desc.handle, record->route.traffic_class, record->channel, port,
                    earlier->desc.handle, earlier->channel);
            break;
        }
        CHECK(model, earlier->channel == record->channel ||
                         earlier->done_cycle < record->first_cycle,
              "handle 0x%04x of class %u started on channel %u of port %u in cycle %llu, before "
              "handle 0x%04x of its class ended on channel %u in cycle %llu",
              record->desc.handle, record->route.traffic_class, record->channel, port,
              (unsigned long long)record->first_cycle, earlier->desc.handle, earlier->channel,
              (unsigned long long)earlier->done_cycle);
    }
    model->checks++;
    while (list->head < list->count && list->items[list->head]->delivered)
        list->head++;
}

void cht_model_mac_frame(cht_model_t *model, uint32_t port, const uint8_t *bytes,
                         unsigned length, int abort, uint32_t t2, uint64_t cycle)
{
    cht_model_mac_frame_channel(model, port, 0, bytes, length, abort, t2, cycle, cycle);
}

void cht_model_mac_frame_channel(cht_model_t *model, uint32_t port, uint32_t channel,
                                 const uint8_t *bytes, unsigned length, int abort, uint32_t t2,
                                 uint64_t first_cycle, uint64_t cycle)
{
    list_t             *list;
    record_t           *record;
    cht_mode_history_t *history;
    cht_edit_job_t      job;
    uint8_t            *expected;
    unsigned            first;
    unsigned            last;
    unsigned            version;
    unsigned            low;
    unsigned            high;
    unsigned            k;
    unsigned            chosen = 0;
    unsigned            refused_write = 0;
    int                 matched = 0;
    int                 refused = 0;
    unsigned            errors = 0;

    advance(model, cycle);
    model->frames++;
    if (port >= CHT_MAX_PORTS || channel >= CHT_CHANNELS) {
        CHECK(model, 0, "frame on port %u channel %u out of range", port, channel);
        return;
    }
    model->mode_chosen[port] = -1;
    list = &model->port_out[port][channel];
    while (list->head < list->count && list->items[list->head] == NULL)
        list->head++;
    CHECK(model, list->head < list->count, "frame of %u bytes on channel %u of port %u in cycle "
          "%llu without a read request of that channel", length, channel, port,
          (unsigned long long)cycle);
    if (list->head >= list->count)
        return;
    record = list->items[list->head++];
    record->first_cycle = first_cycle;
    record->done_cycle  = cycle;
    check_class_order(model, record, port);
    record->delivered = 1;
    cht_select_mac_frame_channel(model->select, port, channel, record->route.traffic_class,
                                 record->desc.length, record->select_first);
    CHECK(model, record->has_data, "frame for handle 0x%04x on port %u left without frame data "
          "from the packet buffer", record->desc.handle, port);
    if (!record->has_data)
        return;

    memset(&job, 0, sizeof job);
    job.length        = record->desc.length;
    job.tag_present   = record->desc.tag_present;
    job.marked        = record->marked || record->check_marked;
    job.shaped        = record->route.shaped;
    job.latency_class = record->route.shaped ? record->route.latency_class : 0;
    job.t2            = t2;

    /* The EtherType is sampled at the first input beat */
    first = cht_config_at(&model->config, record->out_cycle ? record->out_cycle - 1 : 0);
    last  = cht_config_at(&model->config, cycle + model->apb_window);

    /* Shaped frames enter their transmission queue with t1 equal to their
     * release key. Unshaped frames take the local time of their
     * admission decision, which lies after the descriptor and before its
     * read request. */
    regulate_upto(model, record);

    /* Modes of a port are taken in write order across the frames of each
     * channel, which reach the MAC in selection order, so the lowest
     * matching entry at or above the channel's floor is chosen */
    history = &model->config.modes[port];
    mode_window(model, record, port, &low, &high);
    if (low < model->mode_floor[port][channel])
        low = model->mode_floor[port][channel];
    model->mode_frames++;
    for (k = low + 1; k <= high; k++) {
        if (history->items[k].mode != history->items[low].mode) {
            model->mode_ambiguous++;
            for (k = low + 1; k <= high; k++)
                history->items[k].ambiguous++;
            break;
        }
    }

    expected = (unsigned char *)malloc(CHT_MAX_BYTES + 64);
    for (k = low; k <= high && !matched; k++) {
        for (version = first; version <= last && !matched; version++) {
            unsigned out_length;
            int      out_abort;

            job.mode      = history->items[k].mode;
            job.ethertype = cht_config_csr(&model->config, version)->ethertype;
            job.t1        = job.mode == CHT_MODE_INSERT ? insert_t1(record, bytes, length, t2)
                                                        : record->key;
            out_length    = cht_edit_frame(&job, record->data, record->data_length,
                                           record->read_error, expected, &out_abort, &errors);
            if (out_length != length || out_abort != abort || memcmp(expected, bytes, length) != 0)
                continue;
            if (job.mode != CHT_MODE_INSERT || insert_tag_fits(record, bytes, length, t2)) {
                matched = 1;
                chosen  = k;
            } else if (!refused) {
                refused       = 1;
                refused_write = k;
            }
        }
    }

    /* A stored tag that already holds the flags and delay of an insert
     * leaves with the same bytes in transparent mode, so an insert with an
     * impossible t1 gives way to a later write and is reported only when no
     * write explains the frame. */
    if (!matched && refused) {
        matched = 1;
        chosen  = refused_write;
    }

    /* Error events follow the last MAC beat by one cycle, whatever the mode */
    if (errors & CHT_ERROR_FCS)
        event_add(&model->error_log[0][port], cycle + 1);
    if (errors & CHT_ERROR_READ)
        event_add(&model->error_log[1][port], cycle + 1);
    if (errors & CHT_ERROR_LENGTH)
        event_add(&model->error_log[2][port], cycle + 1);

    model->checks++;
    if (matched) {
        model->mode_floor[port][channel] = chosen;
        model->mode_chosen[port] = (int)history->items[chosen].mode;
        if (history->items[chosen].mode == CHT_MODE_INSERT)
            check_insert_tag(model, record, bytes, length, t2);
    } else {
        unsigned i;
        unsigned out_length;
        int      out_abort;
        unsigned seen_mode = 0;

        /* Name a mode outside the window when one explains the frame */
        for (k = 0; k < history->count; k++) {
            job.mode      = history->items[k].mode;
            job.ethertype = cht_config_csr(&model->config, last)->ethertype;
            job.t1        = job.mode == CHT_MODE_INSERT ? insert_t1(record, bytes, length, t2)
                                                        : record->key;
            out_length    = cht_edit_frame(&job, record->data, record->data_length,
                                           record->read_error, expected, &out_abort, &errors);
            if (out_length == length && out_abort == abort &&
                memcmp(expected, bytes, length) == 0) {
                seen_mode = 1 + job.mode;
                break;
            }
        }
        job.mode      = history->items[low].mode;
        job.ethertype = cht_config_csr(&model->config, first)->ethertype;
        job.t1        = job.mode == CHT_MODE_INSERT ? insert_t1(record, bytes, length, t2)
                                                    : record->key;
        out_length    = cht_edit_frame(&job, record->data, record->data_length,
                                       record->read_error, expected, &out_abort, &errors);
        for (i = 0; i < length && i < out_length && expected[i] == bytes[i]; i++)
            ;
        message(model, 1, "frame for handle 0x%04x on port %u (modes %u to %u of writes %u to "
                "%u, tag %d, length %u, errors 0x%x): seen %u bytes abort %d, expected %u bytes "
                "abort %d, first difference at byte %u (seen 0x%02x, expected 0x%02x)%s%s",
                record->desc.handle, port, history->items[low].mode, history->items[high].mode,
                low, high, job.tag_present, job.length, errors, length, abort, out_length,
                out_abort, i, i < length ? bytes[i] : 0, i < out_length ? expected[i] : 0,
                seen_mode ? ", frame matches mode " : "",
                seen_mode ? (seen_mode == 1 ? "transparent" : seen_mode == 2 ? "insert" : "strip")
                          : "");
    }

    free(expected);
    free(record->data);
    record->data     = NULL;
    record->has_data = 0;
}

int cht_model_frame_mode(const cht_model_t *model, unsigned port)
{
    return port < CHT_MAX_PORTS ? model->mode_chosen[port] : -1;
}

/* Frames whose window held more than one mode, per write of the port */
void cht_model_mode_summary(const cht_model_t *model, unsigned port, char *text, unsigned size)
{
    const cht_mode_history_t *history = &model->config.modes[port];
    unsigned                  used    = 0;
    unsigned                  k;

    text[0] = '\0';
    if (port >= CHT_MAX_PORTS)
        return;
    used = (unsigned)snprintf(text, size, "port %u writes %u ambiguous", port,
                              history->count - 1);
    for (k = 1; k < history->count && used < size; k++)
        used += (unsigned)snprintf(text + used, size - used, " %u", history->items[k].ambiguous);
}

uint64_t cht_model_mode_ambiguous(const cht_model_t *model, uint64_t *frames)
{
    *frames = model->mode_frames;
    return model->mode_ambiguous;
}

/* ==========================================================================
 * Frame preemption
 * ========================================================================== */

unsigned cht_model_class_channels(cht_model_t *model, unsigned port, unsigned traffic_class,
                                  uint64_t first, uint64_t last)
{
    return cht_select_channels(model->select, port, traffic_class, first, last);
}

uint64_t cht_model_channel_count(const cht_model_t *model, unsigned which)
{
    return which < CHT_CHANNEL_COUNTS ? model->channel_counts[which] : 0;
}

uint64_t cht_model_hold_count(const cht_model_t *model, unsigned which)
{
    return which < CHT_HOLD_COUNTS ? model->hold_counts[which] : 0;
}

int cht_model_hold_expect(cht_model_t *model, unsigned port, uint64_t cycle)
{
    return cht_select_hold_level(model->select, port, cycle);
}

/* A mismatch is reported at the first cycle of each run of them and
 * counted in every cycle */
static void hold_judge(cht_model_t *model, uint64_t upto)
{
    while (model->hold_next <= upto) {
        uint64_t cycle = model->hold_next++;
        uint32_t levels;
        unsigned port;

        if (!cht_select_hold_observed(model->select, cycle, &levels))
            continue;
        for (port = 0; port < model->build.ports; port++) {
            int      expect = cht_select_hold_level(model->select, port, cycle);
            unsigned level  = (levels >> port) & 1u;

            if (expect == CHT_HOLD_UNKNOWN)
                continue;
            model->hold_counts[CHT_HOLD_JUDGED]++;
            if (level)
                model->hold_counts[CHT_HOLD_HIGH_CYCLES]++;
            if (expect == CHT_HOLD_EITHER) {
                model->hold_counts[CHT_HOLD_FREE]++;
                continue;
            }
            model->checks++;
            if ((int)level == expect)
                continue;
            model->hold_counts[CHT_HOLD_MISMATCH]++;
            if (model->hold_bad_until[port] + 1 != cycle)
                message(model, 1, "hold_request[%u] is %u in cycle %llu, the gate list gives %d",
                        port, level, (unsigned long long)cycle, expect);
            model->hold_bad_until[port] = cycle;
        }
    }
}

/* A level is judged once every swap that can have been executed by its
 * cycle has been reported, which takes the APB window and the 8 cycles of
 * the hold latency */
void cht_model_sync(cht_model_t *model, uint64_t cycle, uint64_t sync_time, int valid)
{
    uint64_t margin = model->apb_window + 8;

    cht_select_sync(model->select, cycle, sync_time, valid);
    if (!model->hold_started) {
        model->hold_next    = cycle;
        model->hold_started = 1;
    }
    if (model->hold_next + 4000 < cycle)
        model->hold_next = cycle - 4000;
    if (cycle > margin)
        hold_judge(model, cycle - margin);
}

void cht_model_hold_seen(cht_model_t *model, uint64_t cycle, uint32_t levels)
{
    cht_select_hold_seen(model->select, cycle, levels);
}

int cht_model_gate_frame(cht_model_t *model, unsigned port, unsigned channel, uint64_t first,
                         uint64_t last, char *text, unsigned size)
{
    int verdict = cht_select_gate_frame_channel(model->select, port, channel, first, last, text,
                                                size);

    if (channel == CHT_CHANNEL_PREEMPT && verdict == 0)
        model->channel_counts[CHT_CHANNEL_PREEMPT_GATED]++;
    return verdict;
}

/* ==========================================================================
 * Register reads
 * ========================================================================== */

static void read_counter(cht_model_t *model, const event_log_t *log, const char *name,
                         uint32_t data, uint64_t cycle)
{
    uint32_t low;
    uint32_t high;
    uint64_t first = cycle > model->apb_window + 2 ? cycle - model->apb_window - 2 : 0;

    event_range(log, first, cycle, &low, &high);
    CHECK(model, data - low <= high - low, "%s reads %u, model expects %u to %u", name, data, low,
          high);
}

/* HOLD_STATUS against the hold_request levels seen in the APB window before
 * the read's completion. Unchecked when the test reports no levels. */
static void read_hold_status(cht_model_t *model, uint32_t data, uint64_t cycle)
{
    uint64_t first    = cycle > model->apb_window + 2 ? cycle - model->apb_window - 2 : 0;
    uint32_t seen_low = 0;
    uint32_t seen_high = 0;
    uint32_t levels;
    uint32_t mask     = model->build.ports >= 32 ? 0xFFFFFFFFu
                                                 : (1u << model->build.ports) - 1u;
    uint64_t k;
    int      seen     = 0;

    for (k = first; k <= cycle; k++) {
        if (!cht_select_hold_observed(model->select, k, &levels))
            continue;
        seen = 1;
        seen_high |= levels;
        seen_low |= ~levels;
    }
    if (!seen)
        return;
    CHECK(model, (data & ~mask) == 0 && (data & ~seen_high & mask) == 0 &&
                     (~data & ~seen_low & mask) == 0,
          "HOLD_STATUS reads 0x%08x, hold_request from cycle %llu to %llu was never low on "
          "0x%08x and never high on 0x%08x", data, (unsigned long long)first,
          (unsigned long long)cycle, ~seen_low & mask, ~seen_high & mask);
}

/* A read reported at its completion in cycle c was executed within the APB
 * window before c. Registers without a prediction are not checked. */
void cht_model_apb_read(cht_model_t *model, uint32_t addr, uint32_t data, uint64_t cycle)
{
    const cht_csr_t *csr    = cht_config_csr(&model->config, cht_config_latest(&model->config));
    unsigned         shadow = csr->active_bank ^ 1u;
    unsigned         ports  = model->build.ports;
    char             name[48];
    int              known  = 1;
    uint32_t         value  = 0;
    unsigned         index;

    advance(model, cycle);
    snprintf(name, sizeof name, "register 0x%04x", addr);
    switch (addr) {
    case 0x0000: value = 0x43544D01u; break;
    case 0x0004: value = ports | CHT_NUM_LC << 8 | CHT_NUM_TC << 16; break;
    case 0x0008: value = model->build.line_rate_mbps; break;
    case 0x000C: value = model->build.streams; break;
    case 0x0010: value = model->build.meters; break;
    case 0x0014: value = model->build.descriptors; break;
    case 0x0018: value = model->scratch; break;
    case 0x0020: value = csr->control; break;
    case 0x0024: value = csr->prescale; break;
    case 0x0028: value = csr->ethertype; break;
    case 0x002C: value = csr->max_frame; break;
    case 0x0030: value = 0; break;
    case 0x0034: value = model->time_load_value; break;
    case 0x0080: value = model->config.table_select; break;
    case 0x0084: value = model->config.table_index; break;
    case 0x2080: value = csr->buffer[shadow].alpha; break;
    case 0x2084: value = csr->buffer[shadow].marked_alpha; break;
    case 0x0040:
        CHECK(model, (data & 1u) && ((data >> 2) & 1u) == csr->active_bank,
              "STATUS reads 0x%08x, active bank %u", data, csr->active_bank);
        return;
    case CHT_HOLD_STATUS_ADDR:
        read_hold_status(model, data, cycle);
        return;
    default:
        known = 0;
        break;
    }
    if (addr >= 0x0088u && addr < 0x0098u && model->table_word_known[(addr - 0x0088u) / 4]) {
        value = model->config.table_data[(addr - 0x0088u) / 4];
        known = 1;
    } else if (addr >= 0x0100u && addr < 0x0100u + 4 * CHT_NUM_REASONS) {
        snprintf(name, sizeof name, "DROP_COUNT[%u]", (addr - 0x0100u) / 4);
        read_counter(model, &model->drop_log[(addr - 0x0100u) / 4], name, data, cycle);
        return;
    } else if (addr >= 0x1000u && addr < 0x1000u + 32 * ports &&
               (addr & 31u) <= CHT_PORT_HOLDOVER_OFFSET) {
        const cht_port_regs_t *port = &csr->port[(addr - 0x1000u) / 32];
        const unsigned         values[7] = {port->edit_mode,  port->pcp_tc_map,
                                            port->lc_tc_map,  port->tc_shaped,
                                            port->byte_limit, port->ticks_per_byte,
                                            port->holdover};
        value = values[(addr & 31u) / 4];
        known = 1;
    } else if (addr >= 0x2000u && addr < 0x2020u) {
        value = csr->buffer[shadow].class_min[(addr - 0x2000u) / 4];
        known = 1;
    } else if (addr >= 0x2040u && addr < 0x2040u + 4 * ports) {
        value = csr->buffer[shadow].port_min[(addr - 0x2040u) / 4];
        known = 1;
    }
    for (index = 0; index < ports; index++) {
        if (addr >= 0x0200u + 16 * index && addr < 0x020Cu + 16 * index) {
            static const char *kinds[3] = {"FCS", "READ", "LENGTH"};
            unsigned           kind     = (addr - 0x0200u - 16 * index) / 4;
            snprintf(name, sizeof name, "%s_ERROR_COUNT[%u]", kinds[kind], index);
            read_counter(model, &model->error_log[kind][index], name, data, cycle);
            return;
        }
    }
    if (known)
        CHECK(model, data == value, "%s reads 0x%08x, model expects 0x%08x", name, data, value);
}

/* ==========================================================================
 * End of test
 * ========================================================================== */

void cht_model_final_check(cht_model_t *model)
{
    size_t   i;
    unsigned pending = 0;
    unsigned undelivered = 0;

    settle_upto(model, model->record_count, 1);
    judge_ready(model, 1);
    judge_limits(model, 1);
    if (model->hold_started)
        hold_judge(model, cht_select_history_cycle(model->select));
    for (i = 0; i < model->record_count; i++) {
        record_t *record = model->records[i];
        if (record->outcome == OUT_PENDING) {
            if (pending++ < 8)
                message(model, 1, "handle 0x%04x (descriptor cycle %llu) was neither read nor "
                        "discarded", record->desc.handle, (unsigned long long)record->cycle);
        } else if (record->outcome == OUT_READ && !record->delivered) {
            if (undelivered++ < 8)
                message(model, 1, "handle 0x%04x was read but its frame never reached the MAC",
                        record->desc.handle);
        }
    }
    model->checks++;
    if (pending > 8 || undelivered > 8)
        message(model, 1, "%u descriptors without fate and %u frames not delivered in total",
                pending, undelivered);
}

void cht_model_summary(const cht_model_t *model, char *text, unsigned size)
{
    unsigned used;
    unsigned reason;

    used = (unsigned)snprintf(text, size, "descriptors %llu reads %llu frames %llu releases %llu "
                              "discards", (unsigned long long)model->descriptors,
                              (unsigned long long)model->read_count,
                              (unsigned long long)model->frames,
                              (unsigned long long)model->releases_seen);
    for (reason = 1; reason < CHT_NUM_REASONS && used < size; reason++)
        if (model->discards[reason])
            used += (unsigned)snprintf(text + used, size - used, " %s=%llu", reason_name(reason),
                                       (unsigned long long)model->discards[reason]);
    if (used < size && model->window_counts[CHT_WINDOW_TAKEN])
        used += (unsigned)snprintf(
            text + used, size - used, " swap-write %llu (bank shown %llu, from order %llu, "
            "assumed %llu, same fate %llu)",
            (unsigned long long)model->window_counts[CHT_WINDOW_TAKEN],
            (unsigned long long)model->window_counts[CHT_WINDOW_SHOWN],
            (unsigned long long)model->window_counts[CHT_WINDOW_ORDERED],
            (unsigned long long)model->window_counts[CHT_WINDOW_ASSUMED],
            (unsigned long long)model->window_counts[CHT_WINDOW_SAME]);
    if (used < size && cht_select_swap_most(model->select))
        used += (unsigned)snprintf(text + used, size - used, " swaps-per-reset %u",
                                   cht_select_swap_most(model->select));
    if (used < size)
        snprintf(text + used, size - used, " config-window %llu two-outcome %llu "
                 "priority-contested %llu lost-at-reset %llu checks %llu errors %llu",
                 (unsigned long long)model->ambiguous, (unsigned long long)model->two_outcome,
                 (unsigned long long)model->contested,
                 (unsigned long long)model->reset_lost, (unsigned long long)model->checks,
                 (unsigned long long)model->errors);
}

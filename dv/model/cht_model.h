/* =============================================================================
 * cht_model.h : Chamois-TM transaction-level reference model
 * ========================================================================== */

#ifndef CHT_MODEL_H
#define CHT_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* ==========================================================================
 * Build and constants
 * ========================================================================== */

#define CHT_MAX_PORTS      16
#define CHT_NUM_TC         8
#define CHT_NUM_LC         4
#define CHT_NUM_REASONS    12
#define CHT_TAG_BYTES      8
#define CHT_TAG_OFFSET     12
#define CHT_MIN_FRAME      64
#define CHT_FCS_BYTES      4
#define CHT_MAX_BYTES      16384

enum cht_reason {
    CHT_REASON_NONE        = 0,
    CHT_REASON_MALFORMED   = 1,
    CHT_REASON_STREAM      = 2,
    CHT_REASON_PRIORITY    = 3,
    CHT_REASON_OVERSIZE    = 4,
    CHT_REASON_CLASS_MAP   = 5,
    CHT_REASON_METER       = 6,
    CHT_REASON_NONCONFORM  = 7,
    CHT_REASON_RESIDENCE   = 8,
    CHT_REASON_SHARE       = 9,
    CHT_REASON_BUFFER      = 10,
    CHT_REASON_HEAD_EXPIRY = 11
};

enum cht_edit_mode {
    CHT_MODE_TRANSPARENT = 0,
    CHT_MODE_INSERT      = 1,
    CHT_MODE_STRIP       = 2
};

typedef struct {
    unsigned ports;
    unsigned line_rate_mbps;
    unsigned streams;
    unsigned meters;
    unsigned descriptors;
} cht_build_t;

typedef struct {
    int      stream_valid;
    uint32_t stream;
    uint32_t ingress_port;
    uint32_t egress_port;
    uint32_t pcp;
    uint32_t length;
    uint32_t rx_time;
    uint32_t proc_time;
    uint32_t handle;
    int      tag_present;
    uint32_t tag_delay;
} cht_desc_in_t;

typedef struct {
    int      enable;
    int      pcp_check;
    unsigned pcp;
    unsigned max_sdu;
    int      meter_valid;
    unsigned meter;
    int      regulator_valid;
    unsigned regulator;
    int      shaped;
    unsigned latency_class;
    int      damp;
    unsigned share;
} cht_stream_entry_t;

/* Job fields that the editor uses */
typedef struct {
    unsigned mode;
    unsigned ethertype;
    unsigned length;
    int      tag_present;
    int      marked;
    int      shaped;
    unsigned latency_class;
    uint32_t t1;
    uint32_t t2;
} cht_edit_job_t;

/* Frame errors seen by the editor */
#define CHT_ERROR_FCS    1u
#define CHT_ERROR_READ   2u
#define CHT_ERROR_LENGTH 4u

typedef struct cht_model cht_model_t;

/* ==========================================================================
 * Time
 * ========================================================================== */

static inline int cht_time_before(uint32_t a, uint32_t b)
{
    return (int32_t)(a - b) < 0;
}

static inline int cht_time_reached(uint32_t now, uint32_t key)
{
    return !cht_time_before(now, key);
}

/* ==========================================================================
 * Pure functions
 * ========================================================================== */

uint32_t cht_crc32(const uint8_t *data, unsigned length);
int      cht_fcs_good(const uint8_t *frame, unsigned length);
void     cht_stream_entry_unpack(const uint32_t words[4], cht_stream_entry_t *entry);
void     cht_stream_entry_pack(const cht_stream_entry_t *entry, uint32_t words[4]);

/* Predicted MAC frame and its length. out must hold CHT_MAX_BYTES + 16. */
unsigned cht_edit_frame(const cht_edit_job_t *job, const uint8_t *in, unsigned in_length,
                        int read_error, uint8_t *out, int *abort, unsigned *errors);
uint32_t cht_tag_delay(uint32_t t1, uint32_t t2);

/* Regulator and damper arithmetic of one shaped frame */
typedef struct {
    int      tag_present;
    uint32_t tag_delay;
    uint32_t link_delay;
    uint32_t t3;
    uint32_t t5;
    uint32_t delta;
} cht_damper_in_t;

typedef struct {
    uint32_t        t5;
    uint32_t        length;
    int             regulated;
    uint32_t        ticks_per_byte;
    uint32_t        burst;
    uint32_t        residence;
    int             damped;
    cht_damper_in_t damper;
} cht_regulate_in_t;

typedef struct {
    uint32_t bet;
    uint32_t ge;
} cht_regulate_state_t;

typedef struct {
    unsigned reason;
    uint32_t eligibility;
    uint32_t t7;
    int      late;
} cht_regulate_out_t;

uint32_t cht_duration(uint32_t bytes, uint32_t ticks_per_byte);
int      cht_damper_time(const cht_damper_in_t *in, uint32_t *t7);
unsigned cht_regulate(const cht_regulate_in_t *in, cht_regulate_state_t *state,
                      cht_regulate_out_t *out);

/* ==========================================================================
 * Profile meter
 * ========================================================================== */

#define CHT_METER_RING    32
#define CHT_METER_WINDOWS 4
#define CHT_SUM_BITS      44
#define CHT_SUM_MASK      ((UINT64_C(1) << CHT_SUM_BITS) - 1u)

enum cht_verdict {
    CHT_VERDICT_PASS = 0,
    CHT_VERDICT_MARK = 1,
    CHT_VERDICT_DROP = 2
};

typedef struct {
    int      enable;
    unsigned near;
    unsigned far;
    int      jumping;
    unsigned period_shift;
    uint64_t threshold;
} cht_meter_window_t;

typedef struct {
    int                frames;
    int                hold;
    unsigned           granule_shift;
    uint32_t           hold_limit;
    cht_meter_window_t window[CHT_METER_WINDOWS];
    unsigned           admit[16];
} cht_meter_cfg_t;

typedef struct {
    uint64_t sum;
    int64_t  granule;
    unsigned shift;
    uint64_t ring[CHT_METER_RING];
} cht_meter_state_t;

typedef struct {
    unsigned verdict;
    unsigned index;
    uint64_t count[CHT_METER_WINDOWS];
    int64_t  granule;
    unsigned passed;
    uint32_t next_key;
} cht_meter_result_t;

void     cht_meter_state_clear(cht_meter_state_t *state);
void     cht_meter_evaluate(const cht_meter_cfg_t *cfg, const cht_meter_state_t *state,
                            int64_t time, unsigned length, cht_meter_result_t *result);
void     cht_meter_commit(const cht_meter_cfg_t *cfg, cht_meter_state_t *state,
                          const cht_meter_result_t *result, unsigned length);
unsigned cht_meter_check(const cht_meter_cfg_t *cfg, cht_meter_state_t *state, int64_t time,
                         unsigned length, cht_meter_result_t *result);

/* ==========================================================================
 * Scoreboard model
 * ========================================================================== */

cht_model_t *cht_model_create(int large);
void         cht_model_destroy(cht_model_t *model);
void         cht_model_set_verbose(cht_model_t *model, int verbose);

void cht_model_set_apb_window(cht_model_t *model, unsigned cycles);
void cht_model_apb_write_at(cht_model_t *model, uint32_t addr, uint32_t data, uint64_t cycle);
void cht_model_apb_read(cht_model_t *model, uint32_t addr, uint32_t data, uint64_t cycle);
void cht_model_core_reset(cht_model_t *model);
void cht_model_descriptor(cht_model_t *model, const cht_desc_in_t *desc, uint64_t cycle,
                          uint32_t now);
void cht_model_discard(cht_model_t *model, uint32_t handle, int stream_valid, uint32_t stream,
                       uint32_t reason, uint64_t cycle);
void cht_model_read_request(cht_model_t *model, uint32_t port, uint32_t handle,
                            uint32_t length, uint64_t cycle, uint32_t now);
void cht_model_frame_data(cht_model_t *model, uint32_t port, uint32_t handle,
                          const uint8_t *bytes, unsigned length, int read_error);
void cht_model_mac_frame(cht_model_t *model, uint32_t port, const uint8_t *bytes,
                         unsigned length, int abort, uint32_t t2, uint64_t cycle);
void cht_model_release_seen(cht_model_t *model, uint32_t sq, uint32_t t1, uint32_t now,
                            uint64_t cycle);
void cht_model_final_check(cht_model_t *model);

uint64_t    cht_model_checks(const cht_model_t *model);
uint64_t    cht_model_errors(const cht_model_t *model);
const char *cht_model_next_message(cht_model_t *model);
void        cht_model_summary(const cht_model_t *model, char *text, unsigned size);

/* Edit mode of the last frame on a port (-1 when it matched none) */
int      cht_model_frame_mode(const cht_model_t *model, unsigned port);
void     cht_model_mode_summary(const cht_model_t *model, unsigned port, char *text,
                                unsigned size);
uint64_t cht_model_mode_ambiguous(const cht_model_t *model, uint64_t *frames);

/* Configuration and prediction queries, used by the self-test */
const cht_build_t *cht_model_build(const cht_model_t *model);
int  cht_model_filter(cht_model_t *model, const cht_desc_in_t *desc, unsigned *traffic_class,
                      int *shaped, unsigned *latency_class);
int  cht_model_filter_bank(cht_model_t *model, const cht_desc_in_t *desc, unsigned bank);
void cht_model_stream_entry(const cht_model_t *model, unsigned bank, unsigned stream,
                            cht_stream_entry_t *entry);
unsigned cht_model_drop_count(const cht_model_t *model, unsigned reason);

/* Regulator predictions. A stored time that has expired reads as unknown. */
int      cht_model_eligibility(cht_model_t *model, uint32_t handle, uint32_t *eligibility);
uint32_t cht_model_regulator_state(cht_model_t *model, int group, unsigned index, int *known);
uint64_t cht_model_late_count(cht_model_t *model, unsigned shaper_queue);

/* Route that the filter gave the last descriptor with the handle, once its
 * bank is known */
int cht_model_route(cht_model_t *model, uint32_t handle, int *shaped, unsigned *latency_class);

/* Brings the regulator stage up to the last descriptor before the
 * statistics are compared */
void cht_model_settle(cht_model_t *model);

/* A COMMAND write with SWAP set, from its setup phase to its completion.
 * A descriptor taken in between can have either bank, and the model takes
 * the one that its filter verdict shows. */
enum cht_window_count {
    CHT_WINDOW_TAKEN,
    CHT_WINDOW_SHOWN,
    CHT_WINDOW_ORDERED,
    CHT_WINDOW_ASSUMED,
    CHT_WINDOW_SAME,
    CHT_WINDOW_READ_OLD,
    CHT_WINDOW_READ_NEW,
    CHT_WINDOW_RELEASED,
    CHT_WINDOW_METERED,
    CHT_WINDOW_LATER_DISCARD,
    CHT_WINDOW_COUNTS
};

/* Head checks of held heads between the calendar and the meter engine, as
 * the testbench probes them */
enum cht_held_count {
    CHT_HELD_CHECKS,
    CHT_HELD_LAGGING,
    CHT_HELD_RELEASED,
    CHT_HELD_EXPIRED,
    CHT_HELD_COUNTS
};

void     cht_model_head_check(cht_model_t *model, uint32_t sq, uint32_t meter, uint32_t length,
                              uint32_t time, uint32_t now_before, uint32_t floor,
                              int floor_known, uint64_t cycle);
void     cht_model_head_answer(cht_model_t *model, uint32_t sq, int pass, int mark,
                               uint32_t next_key, uint64_t cycle);
uint64_t cht_model_held_count(const cht_model_t *model, unsigned which);
void     cht_model_time(cht_model_t *model, uint64_t cycle, uint32_t now);
uint64_t cht_model_meter_slot(cht_model_t *model, unsigned meter, uint32_t granule,
                              uint32_t now, unsigned slot);

/* Prescaler check on local time sampled in every cycle. A PRESCALE write
 * takes effect in one cycle from first to last. */
void     cht_model_time_base_start(cht_model_t *model);
void     cht_model_prescale_write(cht_model_t *model, unsigned value, uint64_t first,
                                  uint64_t last);
void     cht_model_time_base_sample(cht_model_t *model, uint64_t cycle, uint32_t now);
void     cht_model_time_base_stop(cht_model_t *model);
int      cht_model_prescale_applied(const cht_model_t *model, unsigned k, uint64_t *first,
                                    uint64_t *last);

/* ==========================================================================
 * Frame preemption
 * ========================================================================== */

#define CHT_CHANNELS          2
#define CHT_CHANNEL_EXPRESS   0
#define CHT_CHANNEL_PREEMPT   1

/* Level of hold_request that a cycle allows */
enum cht_hold_level {
    CHT_HOLD_UNKNOWN = -2,
    CHT_HOLD_EITHER  = -1,
    CHT_HOLD_LOW     = 0,
    CHT_HOLD_HIGH    = 1
};

enum cht_hold_count {
    CHT_HOLD_JUDGED,
    CHT_HOLD_FREE,
    CHT_HOLD_HIGH_CYCLES,
    CHT_HOLD_MISMATCH,
    CHT_HOLD_COUNTS
};

enum cht_channel_count {
    CHT_CHANNEL_READS_EXPRESS,
    CHT_CHANNEL_READS_PREEMPT,
    CHT_CHANNEL_EITHER,
    CHT_CHANNEL_PREEMPT_GATED,
    CHT_CHANNEL_COUNTS
};

/* The calls without a channel are those of channel 0 */
void cht_model_read_request_channel(cht_model_t *model, uint32_t port, uint32_t channel,
                                    uint32_t handle, uint32_t length, uint64_t cycle,
                                    uint32_t now);
void cht_model_mac_frame_channel(cht_model_t *model, uint32_t port, uint32_t channel,
                                 const uint8_t *bytes, unsigned length, int abort, uint32_t t2,
                                 uint64_t first_cycle, uint64_t cycle);

/* Channels that the preemptable bit of a class allows for a selection made
 * from cycle first to cycle last: bit 0 express, bit 1 preemptable */
unsigned cht_model_class_channels(cht_model_t *model, unsigned port, unsigned traffic_class,
                                  uint64_t first, uint64_t last);

/* Synchronized time and its valid bit of every cycle, and the hold_request
 * levels seen in a cycle (bit p for port p). A level is judged once every
 * swap that can have been executed before it has been reported. */
void     cht_model_sync(cht_model_t *model, uint64_t cycle, uint64_t sync_time, int valid);
void     cht_model_hold_seen(cht_model_t *model, uint64_t cycle, uint32_t levels);
int      cht_model_hold_expect(cht_model_t *model, unsigned port, uint64_t cycle);
uint64_t cht_model_hold_count(const cht_model_t *model, unsigned which);
uint64_t cht_model_channel_count(const cht_model_t *model, unsigned which);

/* Gate check of the next frame of a channel at the MAC, from its first to
 * its last beat in synchronized time. 0 passed, 1 failed, -1 exempt. */
int cht_model_gate_frame(cht_model_t *model, unsigned port, unsigned channel, uint64_t first,
                         uint64_t last, char *text, unsigned size);

/* Start time of a gate check (section 13.4), all values in nanoseconds
 * modulo 2^32 */
uint32_t cht_start_time(unsigned channel, uint32_t s, uint32_t lead, uint32_t holdover,
                        uint32_t g_express, uint32_t g_all);
/* Budget in bytes from a start and a close time (section 10.7.1) */
uint32_t cht_gate_budget(uint32_t start, uint32_t close, uint32_t bytes_per_ns);
/* Projected end A + N of a frame of W wire bytes, 16 fraction bits */
uint64_t cht_projected_end(uint32_t start, uint32_t wire, uint32_t ns_per_byte);
/* One cycle of a nanosecond projection with 16 fraction bits (sections
 * 10.4 and 13.4). start and duration apply when update is set. */
uint64_t cht_projection_step(uint64_t x, uint32_t s_before, uint32_t s, int held, int update,
                             uint32_t start, uint64_t duration);

void     cht_model_swap_open(cht_model_t *model, uint64_t cycle);
void     cht_model_swap_close(cht_model_t *model, uint64_t cycle, int applied);
uint64_t cht_model_window_count(const cht_model_t *model, unsigned which);

#ifdef __cplusplus
}
#endif

#endif

/* =============================================================================
 * cht_model_dpi.c : DPI-C entry points of the reference model
 * ========================================================================== */

#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#include "svdpi.h"
#include "cht_model.h"

#ifdef __cplusplus
extern "C" {
#endif

#define MODEL(handle) ((cht_model_t *)(handle))

/* Open arrays are copied element by element, because a simulator may not
 * keep them in one block */
static uint8_t *copy_bytes(const svOpenArrayHandle array, unsigned length)
{
    uint8_t *bytes = (uint8_t *)malloc(length ? length : 1);
    int      low   = svLow(array, 1);
    int      high  = svHigh(array, 1);
    unsigned i;

    for (i = 0; i < length; i++) {
        int index = low + (int)i;
        bytes[i]  = index <= high ? *(const uint8_t *)svGetArrElemPtr1(array, index) : 0;
    }
    return bytes;
}

void *cht_dpi_create(int large)
{
    return cht_model_create(large);
}

void cht_dpi_set_apb_window(void *model, unsigned cycles)
{
    cht_model_set_apb_window(MODEL(model), cycles);
}

void cht_dpi_set_verbose(void *model, int verbose)
{
    cht_model_set_verbose(MODEL(model), verbose);
}

void cht_dpi_apb_write(void *model, unsigned addr, unsigned data, uint64_t cycle)
{
    cht_model_apb_write_at(MODEL(model), addr, data, cycle);
}

void cht_dpi_apb_read(void *model, unsigned addr, unsigned data, uint64_t cycle)
{
    cht_model_apb_read(MODEL(model), addr, data, cycle);
}

void cht_dpi_core_reset(void *model)
{
    cht_model_core_reset(MODEL(model));
}

void cht_dpi_descriptor(void *model, svBit stream_valid, unsigned stream, unsigned ingress_port,
                        unsigned egress_port, unsigned pcp, unsigned length, unsigned rx_time,
                        unsigned proc_time, unsigned handle, svBit tag_present,
                        unsigned tag_delay, uint64_t cycle, unsigned now)
{
    cht_desc_in_t desc;

    desc.stream_valid = stream_valid;
    desc.stream       = stream;
    desc.ingress_port = ingress_port;
    desc.egress_port  = egress_port;
    desc.pcp          = pcp;
    desc.length       = length;
    desc.rx_time      = rx_time;
    desc.proc_time    = proc_time;
    desc.handle       = handle;
    desc.tag_present  = tag_present;
    desc.tag_delay    = tag_delay;
    cht_model_descriptor(MODEL(model), &desc, cycle, now);
}

int cht_dpi_filter_bank(void *model, svBit stream_valid, unsigned stream, unsigned ingress_port,
                        unsigned egress_port, unsigned pcp, unsigned length, svBit tag_present,
                        unsigned bank)
{
    cht_desc_in_t desc;

    memset(&desc, 0, sizeof desc);
    desc.stream_valid = stream_valid;
    desc.stream       = stream;
    desc.ingress_port = ingress_port;
    desc.egress_port  = egress_port;
    desc.pcp          = pcp;
    desc.length       = length;
    desc.tag_present  = tag_present;
    return cht_model_filter_bank(MODEL(model), &desc, bank);
}

void cht_dpi_discard(void *model, unsigned handle, svBit stream_valid, unsigned stream,
                     unsigned reason, uint64_t cycle)
{
    cht_model_discard(MODEL(model), handle, stream_valid, stream, reason, cycle);
}

void cht_dpi_read_request(void *model, unsigned port, unsigned handle, unsigned length,
                          uint64_t cycle, unsigned now)
{
    cht_model_read_request(MODEL(model), port, handle, length, cycle, now);
}

void cht_dpi_frame_data(void *model, unsigned port, unsigned handle,
                        const svOpenArrayHandle bytes, unsigned length, svBit read_error)
{
    uint8_t *copy = copy_bytes(bytes, length);

    cht_model_frame_data(MODEL(model), port, handle, copy, length, read_error);
    free(copy);
}

void cht_dpi_mac_frame(void *model, unsigned port, const svOpenArrayHandle bytes,
                       unsigned length, svBit abort, unsigned t2, uint64_t cycle)
{
    uint8_t *copy = copy_bytes(bytes, length);

    cht_model_mac_frame(MODEL(model), port, copy, length, abort, t2, cycle);
    free(copy);
}

void cht_dpi_release_seen(void *model, unsigned sq, unsigned t1, unsigned now, uint64_t cycle)
{
    cht_model_release_seen(MODEL(model), sq, t1, now, cycle);
}

void cht_dpi_final_check(void *model)
{
    cht_model_final_check(MODEL(model));
}

uint64_t cht_dpi_checks(void *model)
{
    return cht_model_checks(MODEL(model));
}

uint64_t cht_dpi_errors(void *model)
{
    return cht_model_errors(MODEL(model));
}

const char *cht_dpi_next_message(void *model)
{
    const char *text = cht_model_next_message(MODEL(model));

    return text ? text : "";
}

const char *cht_dpi_summary(void *model)
{
    static char text[1024];

    cht_model_summary(MODEL(model), text, sizeof text);
    return text;
}

int cht_dpi_frame_mode(void *model, unsigned port)
{
    return cht_model_frame_mode(MODEL(model), port);
}

const char *cht_dpi_mode_summary(void *model, unsigned port)
{
    static char text[1024];

    cht_model_mode_summary(MODEL(model), port, text, sizeof text);
    return text;
}

uint64_t cht_dpi_mode_ambiguous(void *model, uint64_t *frames)
{
    return cht_model_mode_ambiguous(MODEL(model), frames);
}

/* ==========================================================================
 * Frame preemption
 * ========================================================================== */

void cht_dpi_read_request_channel(void *model, unsigned port, unsigned channel, unsigned handle,
                                  unsigned length, uint64_t cycle, unsigned now)
{
    cht_model_read_request_channel(MODEL(model), port, channel, handle, length, cycle, now);
}

void cht_dpi_mac_frame_channel(void *model, unsigned port, unsigned channel,
                               const svOpenArrayHandle bytes, unsigned length, svBit abort,
                               unsigned t2, uint64_t first_cycle, uint64_t cycle)
{
    uint8_t *copy = copy_bytes(bytes, length);

    cht_model_mac_frame_channel(MODEL(model), port, channel, copy, length, abort, t2,
                                first_cycle, cycle);
    free(copy);
}

unsigned cht_dpi_class_channels(void *model, unsigned port, unsigned traffic_class,
                                uint64_t first, uint64_t last)
{
    return cht_model_class_channels(MODEL(model), port, traffic_class, first, last);
}

void cht_dpi_sync(void *model, uint64_t cycle, uint64_t sync_time, svBit valid)
{
    cht_model_sync(MODEL(model), cycle, sync_time, valid);
}

void cht_dpi_hold_seen(void *model, uint64_t cycle, unsigned levels)
{
    cht_model_hold_seen(MODEL(model), cycle, levels);
}

int cht_dpi_hold_expect(void *model, unsigned port, uint64_t cycle)
{
    return cht_model_hold_expect(MODEL(model), port, cycle);
}

uint64_t cht_dpi_hold_count(void *model, unsigned which)
{
    return cht_model_hold_count(MODEL(model), which);
}

uint64_t cht_dpi_channel_count(void *model, unsigned which)
{
    return cht_model_channel_count(MODEL(model), which);
}

unsigned cht_dpi_start_time(unsigned channel, unsigned s, unsigned lead, unsigned holdover,
                            unsigned g_express, unsigned g_all)
{
    return cht_start_time(channel, s, lead, holdover, g_express, g_all);
}

unsigned cht_dpi_gate_budget(unsigned start, unsigned close, unsigned bytes_per_ns)
{
    return cht_gate_budget(start, close, bytes_per_ns);
}

uint64_t cht_dpi_projected_end(unsigned start, unsigned wire, unsigned ns_per_byte)
{
    return cht_projected_end(start, wire, ns_per_byte);
}

uint64_t cht_dpi_projection_step(uint64_t x, unsigned s_before, unsigned s, svBit held,
                                 svBit update, unsigned start, uint64_t duration)
{
    return cht_projection_step(x, s_before, s, held, update, start, duration);
}

/* ==========================================================================
 * Pure functions for the self-test
 * ========================================================================== */

unsigned cht_dpi_crc32(const svOpenArrayHandle bytes, unsigned length)
{
    uint8_t *copy  = copy_bytes(bytes, length);
    uint32_t value = cht_crc32(copy, length);

    free(copy);
    return value;
}

unsigned cht_dpi_edit_frame(unsigned mode, unsigned ethertype, unsigned length,
                            svBit tag_present, svBit marked, svBit shaped,
                            unsigned latency_class, unsigned t1, unsigned t2,
                            const svOpenArrayHandle in, unsigned in_length, svBit read_error,
                            const svOpenArrayHandle out, int *aborted, int *errors)
{
    cht_edit_job_t job;
    uint8_t       *copy = copy_bytes(in, in_length);
    uint8_t       *result = (uint8_t *)malloc(CHT_MAX_BYTES + 64);
    unsigned       out_length;
    unsigned       error_bits;
    unsigned       i;
    int            low  = svLow(out, 1);
    int            high = svHigh(out, 1);

    job.mode          = mode;
    job.ethertype     = ethertype;
    job.length        = length;
    job.tag_present   = tag_present;
    job.marked        = marked;
    job.shaped        = shaped;
    job.latency_class = latency_class;
    job.t1            = t1;
    job.t2            = t2;
    out_length = cht_edit_frame(&job, copy, in_length, read_error, result, aborted, &error_bits);
    *errors    = (int)error_bits;
    for (i = 0; i < out_length && low + (int)i <= high; i++)
        *(uint8_t *)svGetArrElemPtr1(out, low + (int)i) = result[i];
    free(copy);
    free(result);
    return out_length;
}

int cht_dpi_filter(void *model, svBit stream_valid, unsigned stream, unsigned ingress_port,
                   unsigned egress_port, unsigned pcp, unsigned length, svBit tag_present,
                   int *traffic_class, int *shaped)
{
    cht_desc_in_t desc;
    unsigned      route_class;
    unsigned      latency_class;
    int           reason;

    desc.stream_valid = stream_valid;
    desc.stream       = stream;
    desc.ingress_port = ingress_port;
    desc.egress_port  = egress_port;
    desc.pcp          = pcp;
    desc.length       = length;
    desc.rx_time      = 0;
    desc.proc_time    = 0;
    desc.handle       = 0;
    desc.tag_present  = tag_present;
    desc.tag_delay    = 0;
    reason = cht_model_filter(MODEL(model), &desc, &route_class, shaped, &latency_class);
    *traffic_class = (int)route_class;
    return reason;
}

/* ==========================================================================
 * Regulators and dampers
 * ========================================================================== */

int cht_dpi_route(void *model, unsigned handle, int *shaped, int *latency_class)
{
    unsigned value;
    int      routed = cht_model_route(MODEL(model), handle, shaped, &value);

    *latency_class = (int)value;
    return routed;
}

unsigned cht_dpi_eligibility(void *model, unsigned handle, int *known)
{
    uint32_t value;

    *known = cht_model_eligibility(MODEL(model), handle, &value);
    return value;
}

unsigned cht_dpi_regulator_state(void *model, int group, unsigned index, int *known)
{
    return cht_model_regulator_state(MODEL(model), group, index, known);
}

uint64_t cht_dpi_late_count(void *model, unsigned shaper_queue)
{
    return cht_model_late_count(MODEL(model), shaper_queue);
}

void cht_dpi_swap_open(void *model, uint64_t cycle)
{
    cht_model_swap_open(MODEL(model), cycle);
}

void cht_dpi_swap_close(void *model, uint64_t cycle, int applied)
{
    cht_model_swap_close(MODEL(model), cycle, applied);
}

uint64_t cht_dpi_window_count(void *model, unsigned which)
{
    return cht_model_window_count(MODEL(model), which);
}

void cht_dpi_head_check(void *model, unsigned sq, unsigned meter, unsigned length,
                        unsigned time, unsigned now_before, unsigned floor, int floor_known,
                        uint64_t cycle)
{
    cht_model_head_check(MODEL(model), sq, meter, length, time, now_before, floor, floor_known,
                         cycle);
}

void cht_dpi_head_answer(void *model, unsigned sq, int pass, int mark, unsigned next_key,
                         uint64_t cycle)
{
    cht_model_head_answer(MODEL(model), sq, pass, mark, next_key, cycle);
}

uint64_t cht_dpi_held_count(void *model, unsigned which)
{
    return cht_model_held_count(MODEL(model), which);
}

uint64_t cht_dpi_meter_slot(void *model, unsigned meter, unsigned granule, unsigned now,
                            unsigned slot)
{
    return cht_model_meter_slot(MODEL(model), meter, granule, now, slot);
}

void cht_dpi_time(void *model, uint64_t cycle, unsigned now)
{
    cht_model_time(MODEL(model), cycle, now);
}

/* ==========================================================================
 * Time base
 * ========================================================================== */

void cht_dpi_time_base_start(void *model)
{
    cht_model_time_base_start(MODEL(model));
}

void cht_dpi_prescale_write(void *model, unsigned value, uint64_t first, uint64_t last)
{
    cht_model_prescale_write(MODEL(model), value, first, last);
}

void cht_dpi_time_base_sample(void *model, uint64_t cycle, unsigned now)
{
    cht_model_time_base_sample(MODEL(model), cycle, now);
}

void cht_dpi_time_base_stop(void *model)
{
    cht_model_time_base_stop(MODEL(model));
}

int cht_dpi_prescale_applied(void *model, unsigned k, uint64_t *first, uint64_t *last)
{
    return cht_model_prescale_applied(MODEL(model), k, first, last);
}

unsigned cht_dpi_duration(unsigned bytes, unsigned ticks_per_byte)
{
    return cht_duration(bytes, ticks_per_byte);
}

unsigned cht_dpi_regulate(unsigned t5, unsigned length, svBit regulated, unsigned ticks_per_byte,
                          unsigned burst, unsigned residence, svBit damped, svBit tag_present,
                          unsigned tag_delay, unsigned link_delay, unsigned t3, unsigned delta,
                          unsigned *bet, unsigned *ge, unsigned *eligibility, int *late)
{
    cht_regulate_in_t    in;
    cht_regulate_state_t state;
    cht_regulate_out_t   out;

    memset(&in, 0, sizeof in);
    in.t5                 = t5;
    in.length             = length;
    in.regulated          = regulated;
    in.ticks_per_byte     = ticks_per_byte;
    in.burst              = burst;
    in.residence          = residence;
    in.damped             = damped;
    in.damper.tag_present = tag_present;
    in.damper.tag_delay   = tag_delay;
    in.damper.link_delay  = link_delay;
    in.damper.t3          = t3;
    in.damper.t5          = t5;
    in.damper.delta       = delta;
    state.bet             = *bet;
    state.ge              = *ge;
    cht_regulate(&in, &state, &out);
    *bet         = state.bet;
    *ge          = state.ge;
    *eligibility = out.eligibility;
    *late        = out.late;
    return out.reason;
}

/* ==========================================================================
 * Profile meter sandbox for the self-test
 * ========================================================================== */

typedef struct {
    cht_meter_cfg_t    cfg;
    cht_meter_state_t  state;
    cht_meter_result_t result;
} meter_sandbox_t;

void *cht_dpi_meter_create(void)
{
    return calloc(1, sizeof(meter_sandbox_t));
}

void cht_dpi_meter_destroy(void *sandbox)
{
    free(sandbox);
}

void cht_dpi_meter_config(void *sandbox, svBit frames, unsigned granule_shift, svBit hold)
{
    meter_sandbox_t *meter = (meter_sandbox_t *)sandbox;

    memset(meter, 0, sizeof *meter);
    cht_meter_state_clear(&meter->state);
    meter->cfg.frames        = frames;
    meter->cfg.granule_shift = granule_shift;
    meter->cfg.hold          = hold;
}

void cht_dpi_meter_shift(void *sandbox, unsigned granule_shift)
{
    ((meter_sandbox_t *)sandbox)->cfg.granule_shift = granule_shift;
}

void cht_dpi_meter_window(void *sandbox, unsigned window, svBit enable, unsigned near,
                          unsigned far, svBit jumping, unsigned period_shift, uint64_t threshold)
{
    cht_meter_window_t *entry = &((meter_sandbox_t *)sandbox)->cfg.window[window & 3u];

    entry->enable       = enable;
    entry->near         = near;
    entry->far          = far;
    entry->jumping      = jumping;
    entry->period_shift = period_shift;
    entry->threshold    = threshold;
}

void cht_dpi_meter_admit(void *sandbox, unsigned index, unsigned verdict)
{
    ((meter_sandbox_t *)sandbox)->cfg.admit[index & 15u] = verdict;
}

void cht_dpi_meter_preload(void *sandbox, uint64_t sum, int64_t granule, uint64_t entry)
{
    meter_sandbox_t *meter = (meter_sandbox_t *)sandbox;
    unsigned         i;

    meter->state.sum     = sum & CHT_SUM_MASK;
    meter->state.granule = granule;
    meter->state.shift   = meter->cfg.granule_shift;
    for (i = 0; i < CHT_METER_RING; i++)
        meter->state.ring[i] = entry & CHT_SUM_MASK;
}

unsigned cht_dpi_meter_check(void *sandbox, int64_t time, unsigned length, uint64_t *count0,
                             uint64_t *count1, uint64_t *count2, uint64_t *count3,
                             int64_t *granule, unsigned *next_key)
{
    meter_sandbox_t *meter = (meter_sandbox_t *)sandbox;
    unsigned         verdict;

    verdict   = cht_meter_check(&meter->cfg, &meter->state, time, length, &meter->result);
    *count0   = meter->result.count[0];
    *count1   = meter->result.count[1];
    *count2   = meter->result.count[2];
    *count3   = meter->result.count[3];
    *granule  = meter->result.granule;
    *next_key = meter->result.next_key;
    return verdict;
}

uint64_t cht_dpi_meter_sum(void *sandbox)
{
    return ((meter_sandbox_t *)sandbox)->state.sum;
}

void cht_dpi_destroy(void *model)
{
    cht_model_destroy(MODEL(model));
}

#ifdef __cplusplus
}
#endif

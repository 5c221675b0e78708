/* =============================================================================
 * cht_model_config.c : register map, stream table and stream filter
 * ========================================================================== */

#include <stdlib.h>
#include <string.h>

#include "../../sw/cht_regs.h"
#include "cht_model_int.h"

/* ==========================================================================
 * Stream entry packing
 * ========================================================================== */

#define FIELD(word, name) (((word)[CHT_STREAM_##name##_WORD] & CHT_STREAM_##name##_MASK) >> \
                           CHT_STREAM_##name##_SHIFT)

void cht_stream_entry_unpack(const uint32_t words[4], cht_stream_entry_t *entry)
{
    entry->share           = FIELD(words, SHARE);
    entry->damp            = (int)FIELD(words, DAMP);
    entry->latency_class   = FIELD(words, LATENCY_CLASS);
    entry->shaped          = (int)FIELD(words, SHAPED);
    entry->regulator       = FIELD(words, REGULATOR);
    entry->regulator_valid = (int)FIELD(words, REGULATOR_VALID);
    entry->meter           = FIELD(words, METER);
    entry->meter_valid     = (int)FIELD(words, METER_VALID);
    entry->max_sdu         = FIELD(words, MAX_SDU);
    entry->pcp             = FIELD(words, PCP);
    entry->pcp_check       = (int)FIELD(words, PCP_CHECK);
    entry->enable          = (int)FIELD(words, ENABLE);
}

#undef FIELD

#define PUT(word, name, value) \
    ((word)[CHT_STREAM_##name##_WORD] |=                                               \
     ((uint32_t)(value) << CHT_STREAM_##name##_SHIFT) & CHT_STREAM_##name##_MASK)

void cht_stream_entry_pack(const cht_stream_entry_t *entry, uint32_t words[4])
{
    memset(words, 0, 4 * sizeof words[0]);
    PUT(words, SHARE, entry->share);
    PUT(words, DAMP, entry->damp);
    PUT(words, LATENCY_CLASS, entry->latency_class);
    PUT(words, SHAPED, entry->shaped);
    PUT(words, REGULATOR, entry->regulator);
    PUT(words, REGULATOR_VALID, entry->regulator_valid);
    PUT(words, METER, entry->meter);
    PUT(words, METER_VALID, entry->meter_valid);
    PUT(words, MAX_SDU, entry->max_sdu);
    PUT(words, PCP, entry->pcp);
    PUT(words, PCP_CHECK, entry->pcp_check);
    PUT(words, ENABLE, entry->enable);
}

#undef PUT

/* ==========================================================================
 * Versions
 * ========================================================================== */

static void csr_reset_values(cht_csr_t *csr, const cht_build_t *build, int large)
{
    unsigned p;
    unsigned c;
    unsigned b;

    memset(csr, 0, sizeof *csr);
    csr->control   = CHT_CONTROL_RESET;
    csr->prescale  = CHT_PRESCALE_RESET;
    csr->ethertype = CHT_TAG_ETHERTYPE_RESET;
    csr->max_frame = CHT_MAX_FRAME_RESET;
    for (p = 0; p < build->ports; p++) {
        csr->port[p].edit_mode      = CHT_PORT_EDIT_MODE_RESET;
        csr->port[p].pcp_tc_map     = CHT_PORT_PCP_TC_MAP_RESET;
        csr->port[p].lc_tc_map      = CHT_PORT_LC_TC_MAP_RESET;
        csr->port[p].tc_shaped      = CHT_PORT_TC_SHAPED_RESET;
        csr->port[p].byte_limit     = CHT_PORT_BYTE_LIMIT_RESET;
        csr->port[p].ticks_per_byte = large ? CHT_PORT_TICKS_LARGE_RESET
                                            : CHT_PORT_TICKS_SMALL_RESET;
        csr->port[p].holdover       = large ? CHT_HOLDOVER_LARGE_RESET : CHT_HOLDOVER_SMALL_RESET;
    }
    for (b = 0; b < 2; b++) {
        for (c = 0; c < CHT_NUM_TC; c++)
            csr->buffer[b].class_min[c] = CHT_CLASS_MIN_RESET;
        for (p = 0; p < build->ports; p++)
            csr->buffer[b].port_min[p] = CHT_PORT_MIN_RESET;
        csr->buffer[b].alpha        = CHT_ALPHA_RESET;
        csr->buffer[b].marked_alpha = CHT_MARKED_ALPHA_RESET;
    }
}

static void push_version(cht_config_t *config, const cht_csr_t *csr, uint64_t cycle)
{
    if (config->count == config->capacity) {
        config->capacity = config->capacity ? 2 * config->capacity : 64;
        config->csr      = (cht_csr_t *)realloc(config->csr, config->capacity * sizeof config->csr[0]);
        config->cycle    = (uint64_t *)realloc(config->cycle, config->capacity * sizeof config->cycle[0]);
    }
    config->csr[config->count]   = *csr;
    config->cycle[config->count] = cycle;
    config->count++;
}

static void push_mode(cht_config_t *config, unsigned port, unsigned mode, uint64_t cycle)
{
    cht_mode_history_t *history = &config->modes[port];

    if (history->count == history->capacity) {
        history->capacity = history->capacity ? 2 * history->capacity : 16;
        history->items    = (cht_mode_write_t *)realloc(history->items,
                                                        history->capacity * sizeof history->items[0]);
    }
    history->items[history->count].mode      = mode;
    history->items[history->count].cycle     = cycle;
    history->items[history->count].ambiguous = 0;
    history->count++;
}

void cht_config_init(cht_config_t *config, const cht_build_t *build, int large)
{
    memset(config, 0, sizeof *config);
    config->stream[0] = (cht_entry_history_t *)calloc(build->streams, sizeof(cht_entry_history_t));
    config->stream[1] = (cht_entry_history_t *)calloc(build->streams, sizeof(cht_entry_history_t));
    config->meters    = cht_meter_tables_create(build->meters);
    cht_config_reset(config, build, large);
}

void cht_config_free(cht_config_t *config, const cht_build_t *build)
{
    unsigned b;
    unsigned s;

    for (b = 0; b < 2; b++) {
        for (s = 0; s < build->streams; s++)
            free(config->stream[b][s].items);
        free(config->stream[b]);
    }
    cht_meter_tables_free(config->meters);
    for (s = 0; s < CHT_MAX_PORTS; s++)
        free(config->modes[s].items);
    free(config->csr);
    free(config->cycle);
    memset(config, 0, sizeof *config);
}

/* A core reset clears the configuration and every table, and the epoch
 * starts over at version 0 */
void cht_config_reset(cht_config_t *config, const cht_build_t *build, int large)
{
    cht_csr_t csr;
    unsigned  b;
    unsigned  s;

    for (b = 0; b < 2; b++)
        for (s = 0; s < build->streams; s++)
            config->stream[b][s].count = 0;
    cht_meter_tables_reset(config->meters);
    config->count        = 0;
    config->table_select = 0;
    config->table_index  = 0;
    memset(config->table_data, 0, sizeof config->table_data);
    csr_reset_values(&csr, build, large);
    push_version(config, &csr, 0);
    for (s = 0; s < CHT_MAX_PORTS; s++) {
        config->modes[s].count = 0;
        push_mode(config, s, CHT_PORT_EDIT_MODE_RESET, 0);
    }
}

unsigned cht_config_latest(const cht_config_t *config)
{
    return config->count - 1;
}

/* Last version whose write completed in or before the cycle */
unsigned cht_config_at(const cht_config_t *config, uint64_t cycle)
{
    unsigned version = config->count - 1;

    while (version > 0 && config->cycle[version] > cycle)
        version--;
    return version;
}

const cht_csr_t *cht_config_csr(const cht_config_t *config, unsigned version)
{
    if (version >= config->count)
        version = config->count - 1;
    return &config->csr[version];
}

void cht_config_entry(const cht_config_t *config, unsigned bank, unsigned stream,
                      unsigned version, cht_stream_entry_t *entry)
{
    const cht_entry_history_t *history = &config->stream[bank & 1][stream];
    unsigned                   i       = history->count;

    memset(entry, 0, sizeof *entry);
    while (i > 0) {
        i--;
        if (history->items[i].version <= version) {
            *entry = history->items[i].entry;
            return;
        }
    }
}

static void entry_write(cht_config_t *config, unsigned bank, unsigned stream, unsigned version,
                        const cht_stream_entry_t *entry)
{
    cht_entry_history_t *history = &config->stream[bank & 1][stream];

    if (history->count == history->capacity) {
        history->capacity = history->capacity ? 2 * history->capacity : 2;
        history->items    = (cht_entry_version_t *)realloc(history->items,
                                                    history->capacity * sizeof history->items[0]);
    }
    history->items[history->count].version = version;
    history->items[history->count].entry   = *entry;
    history->count++;
}

/* ==========================================================================
 * APB writes
 * ========================================================================== */

void cht_config_write(cht_config_t *config, const cht_build_t *build, uint32_t addr,
                      uint32_t data, uint64_t cycle)
{
    cht_csr_t csr     = config->csr[config->count - 1];
    unsigned  version = config->count;
    unsigned  shadow  = csr.active_bank ^ 1u;
    unsigned  p;
    unsigned  c;

    switch (addr) {
    case CHT_CONTROL:
        csr.control = data & CHT_CONTROL_INTAKE_ENABLE;
        break;
    case CHT_PRESCALE:
        csr.prescale = data & CHT_PRESCALE_MASK;
        break;
    case CHT_TAG_ETHERTYPE:
        csr.ethertype = data & CHT_TAG_ETHERTYPE_MASK;
        break;
    case CHT_MAX_FRAME:
        csr.max_frame = data & CHT_MAX_FRAME_MASK;
        break;
    case CHT_COMMAND:
        if (data & CHT_COMMAND_SWAP)
            csr.active_bank ^= 1u;
        break;
    case CHT_TBL_SELECT:
        config->table_select = data & CHT_TBL_SELECT_MASK;
        break;
    case CHT_TBL_INDEX:
        config->table_index = data & CHT_TBL_INDEX_MASK;
        break;
    case CHT_TBL_COMMAND:
        /* A read loads the window with the entry, which later writes may
         * send back unchanged */
        if (config->table_select == CHT_TABLE_STREAM) {
            cht_stream_entry_t entry;
            if (data & CHT_TBL_COMMAND_WRITE) {
                if (config->table_index < build->streams) {
                    cht_stream_entry_unpack(config->table_data, &entry);
                    entry_write(config, shadow, config->table_index, version, &entry);
                }
            } else if (config->table_index < build->streams) {
                cht_config_entry(config, shadow, config->table_index, version, &entry);
                cht_stream_entry_pack(&entry, config->table_data);
            } else {
                memset(config->table_data, 0, sizeof config->table_data);
            }
        } else if (config->table_select == CHT_TABLE_METER_CFG) {
            cht_meter_table_command(config->meters, shadow, config->table_index,
                                    (data & CHT_TBL_COMMAND_WRITE) != 0, version,
                                    config->table_data);
        } else if (!(data & CHT_TBL_COMMAND_WRITE)) {
            memset(config->table_data, 0, sizeof config->table_data);
        }
        break;
    case CHT_ALPHA:
        csr.buffer[shadow].alpha = data;
        break;
    case CHT_MARKED_ALPHA:
        csr.buffer[shadow].marked_alpha = data;
        break;
    default:
        if (addr >= CHT_TBL_DATA(0) && addr < CHT_TBL_DATA(CHT_TBL_DATA_WORDS)) {
            config->table_data[(addr - CHT_TBL_DATA(0)) / 4] = data;
        } else if (addr >= CHT_PORT_EDIT_MODE(0) && addr < CHT_PORT_EDIT_MODE(build->ports)) {
            p = (addr - CHT_PORT_EDIT_MODE(0)) / 32;
            switch ((addr - CHT_PORT_EDIT_MODE(0)) % 32) {
            case 0x00:
                csr.port[p].edit_mode = data & 3u;
                push_mode(config, p, csr.port[p].edit_mode, cycle);
                break;
            case 0x04: csr.port[p].pcp_tc_map     = data & CHT_PORT_PCP_TC_MAP_MASK; break;
            case 0x08: csr.port[p].lc_tc_map      = data & CHT_PORT_LC_TC_MAP_MASK; break;
            case 0x0C: csr.port[p].tc_shaped      = data & CHT_PORT_TC_SHAPED_MASK; break;
            case 0x10: csr.port[p].byte_limit     = data & CHT_PORT_BYTE_LIMIT_MASK; break;
            case 0x14: csr.port[p].ticks_per_byte = data & CHT_PORT_TICKS_MASK; break;
            case CHT_PORT_HOLDOVER_OFFSET:
                csr.port[p].holdover = data & CHT_PORT_HOLDOVER_MASK;
                break;
            default: break;
            }
        } else if (addr >= CHT_CLASS_MIN(0) && addr < CHT_CLASS_MIN(CHT_NUM_TC)) {
            c                               = (addr - CHT_CLASS_MIN(0)) / 4;
            csr.buffer[shadow].class_min[c] = data & CHT_MIN_MASK;
        } else if (addr >= CHT_PORT_MIN(0) && addr < CHT_PORT_MIN(build->ports)) {
            p                              = (addr - CHT_PORT_MIN(0)) / 4;
            csr.buffer[shadow].port_min[p] = data & CHT_MIN_MASK;
        }
        break;
    }
    push_version(config, &csr, cycle);
}

/* ==========================================================================
 * Stream filter
 * ========================================================================== */

/* The bank comes from the version in force when the descriptor was taken,
 * and everything else from the version of the lookup */
void cht_config_filter(const cht_config_t *config, const cht_build_t *build,
                       const cht_desc_in_t *desc, unsigned bank_version, unsigned version,
                       cht_filter_t *result)
{
    cht_config_filter_bank(config, build, desc, cht_config_csr(config, bank_version)->active_bank,
                           version, result);
}

void cht_config_filter_bank(const cht_config_t *config, const cht_build_t *build,
                            const cht_desc_in_t *desc, unsigned bank, unsigned version,
                            cht_filter_t *result)
{
    const cht_csr_t       *csr = cht_config_csr(config, version);
    const cht_port_regs_t *port;
    cht_stream_entry_t     entry;
    unsigned               route_class;

    memset(result, 0, sizeof *result);
    result->bank = bank;

    if (desc->ingress_port >= build->ports || desc->egress_port >= build->ports ||
        desc->length < CHT_MIN_FRAME || desc->length > csr->max_frame) {
        result->reason = CHT_REASON_MALFORMED;
        return;
    }
    port = &csr->port[desc->egress_port];
    if (port->edit_mode == CHT_MODE_INSERT && !desc->tag_present &&
        desc->length + CHT_TAG_BYTES > csr->max_frame) {
        result->reason = CHT_REASON_MALFORMED;
        return;
    }

    memset(&entry, 0, sizeof entry);
    if (desc->stream_valid) {
        if (desc->stream >= build->streams) {
            result->reason = CHT_REASON_STREAM;
            return;
        }
        cht_config_entry(config, result->bank, desc->stream, version, &entry);
        if (!entry.enable) {
            result->reason = CHT_REASON_STREAM;
            return;
        }
        if (entry.pcp_check && desc->pcp != entry.pcp) {
            result->reason = CHT_REASON_PRIORITY;
            return;
        }
        if (desc->length > entry.max_sdu) {
            result->reason = CHT_REASON_OVERSIZE;
            return;
        }
    }

    result->shaped = desc->stream_valid && entry.shaped;
    if (result->shaped) {
        result->latency_class = entry.latency_class;
        route_class           = (port->lc_tc_map >> (3 * entry.latency_class)) & 7u;
    } else {
        result->latency_class = 0;
        route_class           = (port->pcp_tc_map >> (3 * desc->pcp)) & 7u;
    }
    result->traffic_class = route_class;
    if ((int)((port->tc_shaped >> route_class) & 1u) != result->shaped) {
        result->reason = CHT_REASON_CLASS_MAP;
        return;
    }
    result->share  = desc->stream_valid ? entry.share : 0;
    result->reason = CHT_REASON_NONE;
}

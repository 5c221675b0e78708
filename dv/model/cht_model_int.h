/* =============================================================================
 * cht_model_int.h : reference model internals shared by its sources
 * ========================================================================== */

#ifndef CHT_MODEL_INT_H
#define CHT_MODEL_INT_H

#include <stdint.h>

#include "cht_model.h"

#ifdef __cplusplus
extern "C" {
#endif

typedef struct cht_meter_tables cht_meter_tables_t;
typedef struct cht_meter_engine cht_meter_engine_t;

/* ==========================================================================
 * Registers and tables
 * ========================================================================== */

typedef struct {
    unsigned edit_mode;
    unsigned pcp_tc_map;
    unsigned lc_tc_map;
    unsigned tc_shaped;
    unsigned byte_limit;
    unsigned ticks_per_byte;
    unsigned holdover;
} cht_port_regs_t;

/* Frame preemption registers (section 13.2) */
#define CHT_HOLD_STATUS_ADDR      0x005Cu
#define CHT_PORT_HOLDOVER_OFFSET  0x18u
#define CHT_PORT_HOLDOVER_MASK    0xFFFFu
#define CHT_HOLDOVER_LARGE_RESET  1234u
#define CHT_HOLDOVER_SMALL_RESET  4935u

typedef struct {
    unsigned class_min[CHT_NUM_TC];
    unsigned port_min[CHT_MAX_PORTS];
    unsigned alpha;
    unsigned marked_alpha;
} cht_buffer_regs_t;

typedef struct {
    unsigned          control;
    unsigned          prescale;
    unsigned          ethertype;
    unsigned          max_frame;
    unsigned          active_bank;
    cht_port_regs_t   port[CHT_MAX_PORTS];
    cht_buffer_regs_t buffer[2];
} cht_csr_t;

/* One stream entry value and the configuration version that wrote it */
typedef struct {
    unsigned           version;
    cht_stream_entry_t entry;
} cht_entry_version_t;

typedef struct {
    cht_entry_version_t *items;
    unsigned             count;
    unsigned             capacity;
} cht_entry_history_t;

/* Edit mode writes of one port in write order. Entry 0 is the reset
 * value of the epoch. */
typedef struct {
    unsigned mode;
    uint64_t cycle;
    unsigned ambiguous;
} cht_mode_write_t;

typedef struct {
    cht_mode_write_t *items;
    unsigned          count;
    unsigned          capacity;
} cht_mode_history_t;

/* Every APB write opens a configuration version. Version 0 is the reset
 * state of the epoch. */
typedef struct {
    cht_csr_t *csr;
    uint64_t  *cycle;
    unsigned   count;
    unsigned   capacity;

    cht_entry_history_t *stream[2];
    cht_mode_history_t   modes[CHT_MAX_PORTS];

    unsigned table_select;
    unsigned table_index;
    uint32_t table_data[4];

    cht_meter_tables_t *meters;
} cht_config_t;

/* Filter result of one descriptor under one configuration version */
typedef struct {
    unsigned reason;
    unsigned bank;
    int      shaped;
    unsigned latency_class;
    unsigned traffic_class;
    unsigned share;
} cht_filter_t;

/* Profile meter tables and states (cht_model_meter.c) */
cht_meter_tables_t *cht_meter_tables_create(unsigned meters);
void                cht_meter_tables_free(cht_meter_tables_t *tables);
void                cht_meter_tables_reset(cht_meter_tables_t *tables);
void                cht_meter_table_command(cht_meter_tables_t *tables, unsigned bank,
                                            unsigned index, int write, unsigned version,
                                            uint32_t data[4]);
void                cht_meter_cfg_unpack(const uint32_t words[3][4], cht_meter_cfg_t *cfg);
void                cht_meter_cfg_at(const cht_meter_tables_t *tables, unsigned bank,
                                     unsigned meter, unsigned version, cht_meter_cfg_t *cfg);
cht_meter_engine_t *cht_meter_engine_create(unsigned meters);
void                cht_meter_engine_free(cht_meter_engine_t *engine);
void                cht_meter_engine_reset(cht_meter_engine_t *engine);
int64_t             cht_meter_engine_time(cht_meter_engine_t *engine, uint32_t now,
                                          uint32_t time);
void                cht_meter_engine_time_load(cht_meter_engine_t *engine, uint32_t value);
unsigned            cht_meter_engine_check(cht_meter_engine_t *engine,
                                           const cht_meter_cfg_t *cfg, unsigned meter,
                                           int64_t time, unsigned length,
                                           cht_meter_result_t *result);
void                cht_meter_engine_view(const cht_meter_engine_t *engine,
                                          const cht_meter_cfg_t *cfg, unsigned meter,
                                          int64_t time, uint64_t slots[CHT_METER_RING],
                                          uint64_t *sum, int64_t *granule);
void                cht_meter_engine_summary(const cht_meter_engine_t *engine,
                                             uint64_t counts[4]);

void               cht_config_init(cht_config_t *config, const cht_build_t *build, int large);
void               cht_config_free(cht_config_t *config, const cht_build_t *build);
void               cht_config_reset(cht_config_t *config, const cht_build_t *build, int large);
void               cht_config_write(cht_config_t *config, const cht_build_t *build,
                                    uint32_t addr, uint32_t data, uint64_t cycle);
unsigned           cht_config_latest(const cht_config_t *config);
unsigned           cht_config_at(const cht_config_t *config, uint64_t cycle);
const cht_csr_t   *cht_config_csr(const cht_config_t *config, unsigned version);
void               cht_config_entry(const cht_config_t *config, unsigned bank, unsigned stream,
                                    unsigned version, cht_stream_entry_t *entry);
void               cht_config_filter(const cht_config_t *config, const cht_build_t *build,
                                     const cht_desc_in_t *desc, unsigned bank_version,
                                     unsigned version, cht_filter_t *result);
void               cht_config_filter_bank(const cht_config_t *config, const cht_build_t *build,
                                          const cht_desc_in_t *desc, unsigned bank,
                                          unsigned version, cht_filter_t *result);

/* ==========================================================================
 * Regulators and dampers
 * ========================================================================== */

/* Entry layouts of TBL_REGULATOR and TBL_DAMPER, as bit positions in the
 * 128-bit entry */
#ifndef CHT_TABLE_DAMPER
#define CHT_TABLE_DAMPER                 6u
#endif
#ifndef CHT_TABLE_REG_STATE
#define CHT_TABLE_REG_STATE              11u
#endif
#define CHT_REGULATOR_TICKS_LOW          0u
#define CHT_REGULATOR_TICKS_WIDTH        24u
#define CHT_REGULATOR_BURST_LOW          32u
#define CHT_REGULATOR_BURST_WIDTH        20u
#define CHT_REGULATOR_RESIDENCE_LOW      64u
#define CHT_REGULATOR_RESIDENCE_WIDTH    30u
#define CHT_DAMPER_ENTRIES               (64u + CHT_MAX_PORTS)
#define CHT_DAMPER_DELTA_INDEX(port, lc) (4u * (port) + (lc))
#define CHT_DAMPER_LINK_INDEX(port)      (64u + (port))
#define CHT_DAMPER_VALUE_LOW             0u
#define CHT_DAMPER_VALUE_WIDTH           30u

typedef struct {
    uint32_t ticks_per_byte;
    uint32_t burst;
    uint32_t residence;
} cht_regulator_entry_t;

typedef struct {
    unsigned bank;
    unsigned version;
    uint32_t now;
    int      regulator_valid;
    unsigned regulator;
    int      damp;
    unsigned shaper_queue;
    unsigned ingress_port;
    unsigned egress_port;
    unsigned latency_class;
    uint32_t length;
    uint32_t t3;
    uint32_t t5;
    int      tag_present;
    uint32_t tag_delay;
} cht_regulator_frame_t;

typedef struct cht_regulators cht_regulators_t;

cht_regulators_t *cht_regulators_create(const cht_build_t *build);
void              cht_regulators_destroy(cht_regulators_t *regs);
void              cht_regulators_reset(cht_regulators_t *regs);
void              cht_regulators_time_load(cht_regulators_t *regs);
void              cht_regulators_table_write(cht_regulators_t *regs, unsigned table,
                                             unsigned bank, unsigned index, unsigned version,
                                             const uint32_t words[4]);
int               cht_regulators_table_read(const cht_regulators_t *regs, unsigned table,
                                            unsigned bank, unsigned index, unsigned version,
                                            uint32_t words[4]);
void              cht_regulator_entry(const cht_regulators_t *regs, unsigned bank,
                                      unsigned regulator, unsigned version,
                                      cht_regulator_entry_t *entry);
uint32_t          cht_damper_delta(const cht_regulators_t *regs, unsigned bank, unsigned port,
                                   unsigned latency_class, unsigned version);
uint32_t          cht_damper_link_delay(const cht_regulators_t *regs, unsigned bank,
                                        unsigned port, unsigned version);
unsigned          cht_regulators_frame(cht_regulators_t *regs, const cht_regulator_frame_t *frame,
                                       uint32_t *eligibility, int *late);
uint32_t          cht_regulators_state(const cht_regulators_t *regs, int group, unsigned index,
                                       int *known);
uint64_t          cht_regulators_late(const cht_regulators_t *regs, unsigned shaper_queue);

/* ==========================================================================
 * Time base
 * ========================================================================== */

#define CHT_PRESCALE_WRITES 16u

typedef struct cht_time_base cht_time_base_t;

cht_time_base_t *cht_time_base_create(void);
void             cht_time_base_destroy(cht_time_base_t *base);
void             cht_time_base_start(cht_time_base_t *base, unsigned period);
int              cht_time_base_write(cht_time_base_t *base, unsigned value, uint64_t first,
                                     uint64_t last);
int              cht_time_base_sample(cht_time_base_t *base, uint64_t cycle, uint32_t now);
int              cht_time_base_stop(cht_time_base_t *base);
const char      *cht_time_base_text(const cht_time_base_t *base);
uint64_t         cht_time_base_steps(const cht_time_base_t *base);
int              cht_time_base_applied(const cht_time_base_t *base, unsigned k,
                                       uint64_t *first, uint64_t *last);

#ifdef __cplusplus
}
#endif

#endif

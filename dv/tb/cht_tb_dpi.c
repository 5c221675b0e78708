/* =============================================================================
 * cht_tb_dpi.c : CRC-32 and register map helpers for the testbench
 * ========================================================================== */

#include <stdint.h>
#include <string.h>
#include <zlib.h>

#include "../../sw/cht_regs.h"

/* Verilator compiles this file as C++, so the DPI names need C linkage */
#ifdef __cplusplus
extern "C" {
#endif

/* A frame's CRC is folded one beat at a time, byte 0 in the low bits. The
 * FCS bytes of a good frame are the final value, least significant first. */
uint32_t cht_tb_crc_start(void)
{
    return (uint32_t)crc32(0L, Z_NULL, 0);
}

uint32_t cht_tb_crc_beat(uint32_t crc, uint64_t data, int count)
{
    unsigned char bytes[8];
    int i;

    if (count < 0)
        count = 0;
    if (count > 8)
        count = 8;
    for (i = 0; i < count; i++)
        bytes[i] = (unsigned char)(data >> (8 * i));
    return (uint32_t)crc32((uLong)crc, bytes, (uInt)count);
}

/* ==========================================================================
 * Register map from the software header
 * ========================================================================== */

#define CHT_TB_UNKNOWN 0xFFFFFFFFu

struct cht_tb_name {
    const char *name;
    uint32_t    value;
};

static const struct cht_tb_name cht_tb_registers[] = {
    {"ID", CHT_ID},
    {"BUILD_PORTS", CHT_BUILD_PORTS},
    {"BUILD_LINE_RATE", CHT_BUILD_LINE_RATE},
    {"BUILD_STREAMS", CHT_BUILD_STREAMS},
    {"BUILD_METERS", CHT_BUILD_METERS},
    {"BUILD_DESCRIPTORS", CHT_BUILD_DESCRIPTORS},
    {"SCRATCH", CHT_SCRATCH},
    {"CONTROL", CHT_CONTROL},
    {"PRESCALE", CHT_PRESCALE},
    {"TAG_ETHERTYPE", CHT_TAG_ETHERTYPE},
    {"MAX_FRAME", CHT_MAX_FRAME},
    {"COMMAND", CHT_COMMAND},
    {"TIME_LOAD_VALUE", CHT_TIME_LOAD_VALUE},
    {"STATUS", CHT_STATUS},
    {"NOW", CHT_NOW},
    {"CAPTURE_LOCAL", CHT_CAPTURE_LOCAL},
    {"CAPTURE_SYNC_LOW", CHT_CAPTURE_SYNC_LOW},
    {"CAPTURE_SYNC_HIGH", CHT_CAPTURE_SYNC_HIGH},
    {"CAPTURE_SYNC_VALID", CHT_CAPTURE_SYNC_VALID},
    {"FREE_COUNT", CHT_FREE_COUNT},
    {"HOLD_STATUS", CHT_HOLD_STATUS},
    {"IRQ_STATUS", CHT_IRQ_STATUS},
    {"IRQ_ENABLE", CHT_IRQ_ENABLE},
    {"IRQ_DROP_SELECT", CHT_IRQ_DROP_SELECT},
    {"TBL_SELECT", CHT_TBL_SELECT},
    {"TBL_INDEX", CHT_TBL_INDEX},
    {"TBL_COMMAND", CHT_TBL_COMMAND},
    {"TBL_STATUS", CHT_TBL_STATUS},
    {"ALPHA", CHT_ALPHA},
    {"MARKED_ALPHA", CHT_MARKED_ALPHA},
};

static const struct cht_tb_name cht_tb_constants[] = {
    {"ID_VALUE", CHT_ID_VALUE},
    {"CONTROL_INTAKE_ENABLE", CHT_CONTROL_INTAKE_ENABLE},
    {"COMMAND_TIME_LOAD", CHT_COMMAND_TIME_LOAD},
    {"COMMAND_CAPTURE", CHT_COMMAND_CAPTURE},
    {"COMMAND_SWAP", CHT_COMMAND_SWAP},
    {"CONTROL_RESET", CHT_CONTROL_RESET},
    {"PRESCALE_RESET", CHT_PRESCALE_RESET},
    {"TAG_ETHERTYPE_RESET", CHT_TAG_ETHERTYPE_RESET},
    {"MAX_FRAME_RESET", CHT_MAX_FRAME_RESET},
    {"STATUS_INIT_DONE", CHT_STATUS_INIT_DONE},
    {"STATUS_IDLE", CHT_STATUS_IDLE},
    {"STATUS_ACTIVE_BANK", CHT_STATUS_ACTIVE_BANK},
    {"FREE_COUNT_MASK", CHT_FREE_COUNT_MASK},
    {"IRQ_DROP", CHT_IRQ_DROP},
    {"IRQ_FCS_ERROR", CHT_IRQ_FCS_ERROR},
    {"IRQ_READ_ERROR", CHT_IRQ_READ_ERROR},
    {"IRQ_LENGTH_ERROR", CHT_IRQ_LENGTH_ERROR},
    {"IRQ_ALL", CHT_IRQ_ALL},
    {"IRQ_DROP_SELECT_RESET", CHT_IRQ_DROP_SELECT_RESET},
    {"TBL_COMMAND_WRITE", CHT_TBL_COMMAND_WRITE},
    {"TBL_COMMAND_READ", CHT_TBL_COMMAND_READ},
    {"TBL_STATUS_BUSY", CHT_TBL_STATUS_BUSY},
    {"TABLE_STREAM", CHT_TABLE_STREAM},
    {"TABLE_OCCUPANCY", CHT_TABLE_OCCUPANCY},
    {"TABLE_STAT_ADMIT", CHT_TABLE_STAT_ADMIT},
    {"TABLE_STAT_SQ", CHT_TABLE_STAT_SQ},
    {"TABLE_STAT_TQ", CHT_TABLE_STAT_TQ},
    {"TABLES_PRESENT", CHT_TABLES_PRESENT},
    {"TABLES_BANKED", CHT_TABLES_BANKED},
    {"STATUS_SWAP_PENDING", CHT_STATUS_SWAP_PENDING},
    {"IRQ_SWAP_DONE", CHT_IRQ_SWAP_DONE},
    {"IRQ_TABLE_DONE", CHT_IRQ_TABLE_DONE},
    {"STAT_ADMIT_FRAMES_LSB", CHT_STAT_ADMIT_FRAMES_LSB},
    {"STAT_ADMIT_BYTES_LSB", CHT_STAT_ADMIT_BYTES_LSB},
    {"STAT_ADMIT_MARKED_LSB", CHT_STAT_ADMIT_MARKED_LSB},
    {"STAT_ADMIT_DROPPED_LSB", CHT_STAT_ADMIT_DROPPED_LSB},
    {"STAT_SQ_ENQUEUED_LSB", CHT_STAT_SQ_ENQUEUED_LSB},
    {"STAT_SQ_RELEASED_LSB", CHT_STAT_SQ_RELEASED_LSB},
    {"STAT_SQ_LATE_LSB", CHT_STAT_SQ_LATE_LSB},
    {"STAT_SQ_RECHECK_LSB", CHT_STAT_SQ_RECHECK_LSB},
    {"STAT_TQ_FRAMES_LSB", CHT_STAT_TQ_FRAMES_LSB},
    {"STAT_TQ_BYTES_LSB", CHT_STAT_TQ_BYTES_LSB},
    {"EDIT_TRANSPARENT", CHT_EDIT_TRANSPARENT},
    {"EDIT_INSERT", CHT_EDIT_INSERT},
    {"EDIT_STRIP", CHT_EDIT_STRIP},
    {"PORT_PCP_TC_MAP_RESET", CHT_PORT_PCP_TC_MAP_RESET},
    {"PORT_LC_TC_MAP_RESET", CHT_PORT_LC_TC_MAP_RESET},
    {"PORT_TC_SHAPED_RESET", CHT_PORT_TC_SHAPED_RESET},
    {"PORT_BYTE_LIMIT_RESET", CHT_PORT_BYTE_LIMIT_RESET},
    {"PORT_TICKS_LARGE_RESET", CHT_PORT_TICKS_LARGE_RESET},
    {"PORT_TICKS_SMALL_RESET", CHT_PORT_TICKS_SMALL_RESET},
    {"CLASS_MIN_RESET", CHT_CLASS_MIN_RESET},
    {"PORT_MIN_RESET", CHT_PORT_MIN_RESET},
    {"ALPHA_RESET", CHT_ALPHA_RESET},
    {"MARKED_ALPHA_RESET", CHT_MARKED_ALPHA_RESET},
    {"HOLDOVER_LARGE_RESET", CHT_HOLDOVER_LARGE_RESET},
    {"HOLDOVER_SMALL_RESET", CHT_HOLDOVER_SMALL_RESET},
};

static uint32_t cht_tb_lookup(const struct cht_tb_name *table, size_t count, const char *name)
{
    size_t i;

    for (i = 0; i < count; i++)
        if (strcmp(table[i].name, name) == 0)
            return table[i].value;
    return CHT_TB_UNKNOWN;
}

/* Address of a register, with the index of an indexed register. An unknown
 * name returns all ones, which the testbench treats as a failure. */
uint32_t cht_tb_reg(const char *name, uint32_t index)
{
    if (strcmp(name, "TBL_DATA") == 0)
        return CHT_TBL_DATA(index);
    if (strcmp(name, "DROP_COUNT") == 0)
        return CHT_DROP_COUNT(index);
    if (strcmp(name, "FCS_ERROR_COUNT") == 0)
        return CHT_FCS_ERROR_COUNT(index);
    if (strcmp(name, "READ_ERROR_COUNT") == 0)
        return CHT_READ_ERROR_COUNT(index);
    if (strcmp(name, "LENGTH_ERROR_COUNT") == 0)
        return CHT_LENGTH_ERROR_COUNT(index);
    if (strcmp(name, "PORT_EDIT_MODE") == 0)
        return CHT_PORT_EDIT_MODE(index);
    if (strcmp(name, "PORT_PCP_TC_MAP") == 0)
        return CHT_PORT_PCP_TC_MAP(index);
    if (strcmp(name, "PORT_LC_TC_MAP") == 0)
        return CHT_PORT_LC_TC_MAP(index);
    if (strcmp(name, "PORT_TC_SHAPED") == 0)
        return CHT_PORT_TC_SHAPED(index);
    if (strcmp(name, "PORT_BYTE_LIMIT") == 0)
        return CHT_PORT_BYTE_LIMIT(index);
    if (strcmp(name, "PORT_TICKS_PER_BYTE") == 0)
        return CHT_PORT_TICKS_PER_BYTE(index);
    if (strcmp(name, "PORT_HOLDOVER") == 0)
        return CHT_PORT_HOLDOVER(index);
    if (strcmp(name, "CLASS_MIN") == 0)
        return CHT_CLASS_MIN(index);
    if (strcmp(name, "PORT_MIN") == 0)
        return CHT_PORT_MIN(index);
    return cht_tb_lookup(cht_tb_registers, sizeof cht_tb_registers / sizeof cht_tb_registers[0],
                         name);
}

uint32_t cht_tb_const(const char *name)
{
    return cht_tb_lookup(cht_tb_constants, sizeof cht_tb_constants / sizeof cht_tb_constants[0],
                         name);
}

/* One window word of a stream table entry */
uint32_t cht_tb_stream_word(uint32_t word, uint32_t enable, uint32_t pcp_check, uint32_t pcp,
                            uint32_t max_sdu, uint32_t meter_valid, uint32_t meter,
                            uint32_t regulator_valid, uint32_t regulator, uint32_t shaped,
                            uint32_t latency_class, uint32_t damp, uint32_t share)
{
    uint32_t value = 0;

#define CHT_TB_FIELD(field, x)                                                  \
    if (CHT_STREAM_##field##_WORD == word)                                      \
        value |= ((uint32_t)(x) << CHT_STREAM_##field##_SHIFT) & CHT_STREAM_##field##_MASK;

    CHT_TB_FIELD(SHARE, share)
    CHT_TB_FIELD(DAMP, damp)
    CHT_TB_FIELD(LATENCY_CLASS, latency_class)
    CHT_TB_FIELD(SHAPED, shaped)
    CHT_TB_FIELD(REGULATOR, regulator)
    CHT_TB_FIELD(REGULATOR_VALID, regulator_valid)
    CHT_TB_FIELD(METER, meter)
    CHT_TB_FIELD(METER_VALID, meter_valid)
    CHT_TB_FIELD(MAX_SDU, max_sdu)
    CHT_TB_FIELD(PCP, pcp)
    CHT_TB_FIELD(PCP_CHECK, pcp_check)
    CHT_TB_FIELD(ENABLE, enable)
#undef CHT_TB_FIELD
    return value;
}

#ifdef __cplusplus
}
#endif

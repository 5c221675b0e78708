/* =============================================================================
 * cht_model_edit.c : egress editor prediction and frame check sequence
 * ========================================================================== */

#include <string.h>
#include <zlib.h>

#include "cht_model_int.h"

/* ==========================================================================
 * CRC-32
 * ========================================================================== */

uint32_t cht_crc32(const uint8_t *data, unsigned length)
{
    return (uint32_t)crc32(crc32(0L, Z_NULL, 0), data, length);
}

int cht_fcs_good(const uint8_t *frame, unsigned length)
{
    uint32_t fcs;

    if (length < CHT_FCS_BYTES)
        return 0;
    fcs = (uint32_t)frame[length - 4] | (uint32_t)frame[length - 3] << 8 |
          (uint32_t)frame[length - 2] << 16 | (uint32_t)frame[length - 1] << 24;
    return fcs == cht_crc32(frame, length - CHT_FCS_BYTES);
}

uint32_t cht_tag_delay(uint32_t t1, uint32_t t2)
{
    uint32_t delay = t2 - t1;

    return (delay & 0x80000000u) ? 0xFFFFFFFFu : delay;
}

/* ==========================================================================
 * Editor
 * ========================================================================== */

/* Received data byte i, reading 0 past the end of the data */
static uint8_t data_byte(const uint8_t *in, unsigned data_length, unsigned i)
{
    return i < data_length ? in[i] : 0;
}

unsigned cht_edit_frame(const cht_edit_job_t *job, const uint8_t *in, unsigned in_length,
                        int read_error, uint8_t *out, int *abort, unsigned *errors)
{
    unsigned data_length = in_length >= CHT_FCS_BYTES ? in_length - CHT_FCS_BYTES : 0;
    unsigned longest     = job->length > CHT_MIN_FRAME ? job->length : CHT_MIN_FRAME;
    unsigned out_length;
    unsigned out_data;
    uint8_t  tag[CHT_TAG_BYTES];
    uint32_t delay;
    uint32_t fcs;
    unsigned i;

    *errors = 0;
    if (!cht_fcs_good(in, in_length))
        *errors |= CHT_ERROR_FCS;
    if (read_error)
        *errors |= CHT_ERROR_READ;
    if (in_length != job->length)
        *errors |= CHT_ERROR_LENGTH;

    if (job->mode != CHT_MODE_INSERT && job->mode != CHT_MODE_STRIP) {
        memcpy(out, in, in_length);
        *abort = (*errors & (CHT_ERROR_READ | CHT_ERROR_LENGTH)) != 0;
        return in_length;
    }
    *abort = 0;

    delay  = cht_tag_delay(job->t1, job->t2);
    tag[0] = (uint8_t)(job->ethertype >> 8);
    tag[1] = (uint8_t)job->ethertype;
    tag[2] = (uint8_t)((job->marked ? 0x80u : 0u) | (job->shaped ? 0x40u : 0u) |
                       (job->latency_class & 3u));
    tag[3] = 0;
    tag[4] = (uint8_t)(delay >> 24);
    tag[5] = (uint8_t)(delay >> 16);
    tag[6] = (uint8_t)(delay >> 8);
    tag[7] = (uint8_t)delay;

    if (job->mode == CHT_MODE_INSERT)
        out_length = job->tag_present ? longest : longest + CHT_TAG_BYTES;
    else if (job->tag_present)
        out_length = longest - CHT_TAG_BYTES > CHT_MIN_FRAME ? longest - CHT_TAG_BYTES
                                                             : CHT_MIN_FRAME;
    else
        out_length = longest;
    out_data = out_length - CHT_FCS_BYTES;

    for (i = 0; i < out_data; i++) {
        unsigned source = i;
        int      from_tag = 0;

        if (job->mode == CHT_MODE_INSERT && !job->tag_present) {
            if (i >= CHT_TAG_OFFSET && i < CHT_TAG_OFFSET + CHT_TAG_BYTES)
                from_tag = 1;
            else if (i >= CHT_TAG_OFFSET + CHT_TAG_BYTES)
                source = i - CHT_TAG_BYTES;
        } else if (job->mode == CHT_MODE_INSERT) {
            if (i >= CHT_TAG_OFFSET + 2 && i < CHT_TAG_OFFSET + CHT_TAG_BYTES)
                from_tag = 1;
        } else if (job->tag_present && i >= CHT_TAG_OFFSET) {
            source = i + CHT_TAG_BYTES;
        }
        out[i] = from_tag ? tag[i - CHT_TAG_OFFSET] : data_byte(in, data_length, source);
    }

    fcs = cht_crc32(out, out_data);
    if (*errors)
        fcs = ~fcs;
    for (i = 0; i < CHT_FCS_BYTES; i++)
        out[out_data + i] = (uint8_t)(fcs >> (8 * i));
    return out_length;
}

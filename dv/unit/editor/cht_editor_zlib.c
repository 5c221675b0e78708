/* =============================================================================
 * cht_editor_zlib.c : zlib CRC-32 for the editor testbench
 * ============================================================================= */

#include <zlib.h>

#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

unsigned int tb_crc32_byte(unsigned int crc, unsigned char value) {
  return (unsigned int)crc32((uLong)crc, &value, 1);
}

#ifdef __cplusplus
}
#endif

/* zlib's crc32() for testbenches, reached through DPI-C.
 *
 * SystemVerilog imports (a running CRC starts at 0 and is passed back in):
 *   import "DPI-C" function int unsigned tsh_zlib_crc32(input byte unsigned data[], input int len);
 *   import "DPI-C" function int unsigned tsh_zlib_crc32_byte(input int unsigned crc, input byte unsigned data);
 *   import "DPI-C" function int unsigned tsh_zlib_crc32_beat(input int unsigned crc, input bit [511:0] data, input int len);
 *
 * tsh_zlib_crc32_beat takes the first len bytes of a 512-bit beat, byte lane 0
 * (data[7:0]) first, as on the MAC and transmit buses. Verilator cannot pass
 * a dynamic array or queue to the open-array form, so testbenches that must
 * also run there use the byte and beat forms. Link with -lz.
 */
#include <stdint.h>
#include <zlib.h>
#include "svdpi.h"

#define TSH_BEAT_BYTES 64

/* Some simulators build this file as C++, so keep C linkage. */
#ifdef __cplusplus
extern "C" {
#endif

unsigned int tsh_zlib_crc32(const svOpenArrayHandle data, int len)
{
    uLong crc = crc32(0L, Z_NULL, 0);
    int size = svSize(data, 1);
    int low = svLow(data, 1);

    if (len > size) {
        len = size;
    }
    if (len <= 0) {
        return (unsigned int)crc;
    }

    /* Elements may not be contiguous in every simulator, so take them one at a time. */
    for (int i = 0; i < len; i++) {
        const unsigned char *element = (const unsigned char *)svGetArrElemPtr1(data, low + i);
        if (element == NULL) {
            return 0;
        }
        crc = crc32(crc, element, 1);
    }
    return (unsigned int)crc;
}

unsigned int tsh_zlib_crc32_byte(unsigned int crc, unsigned char data)
{
    return (unsigned int)crc32((uLong)crc, &data, 1);
}

unsigned int tsh_zlib_crc32_beat(unsigned int crc, const svBitVecVal *data, int len)
{
    unsigned char bytes[TSH_BEAT_BYTES];

    if (len > TSH_BEAT_BYTES) {
        len = TSH_BEAT_BYTES;
    }
    if (len <= 0) {
        return crc;
    }
    for (int i = 0; i < len; i++) {
        bytes[i] = (unsigned char)((data[i / 4] >> (8 * (i % 4))) & 0xffu);
    }
    return (unsigned int)crc32((uLong)crc, bytes, (uInt)len);
}

#ifdef __cplusplus
}
#endif

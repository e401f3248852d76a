#include <zlib.h>

// Verilator compiles this file as C++, the import needs the C name
#ifdef __cplusplus
extern "C" {
#endif

// zlib's crc32 over the first length bytes of a 256-byte chunk, continuing from crc
unsigned int rfdr_zlib_crc32(unsigned int crc, const unsigned char *chunk, unsigned int length) {
  // zlib returns its initial value for an empty buffer, which would drop a running crc
  if (length == 0) return crc;
  return (unsigned int)crc32(crc, chunk, length);
}

#ifdef __cplusplus
}
#endif

#include <zlib.h>

// Verilator builds this file as C++, the import needs the C name
#ifdef __cplusplus
extern "C" {
#endif

// zlib crc over the first length bytes of a 64 KiB testbench buffer
unsigned int tb_zlib_crc32(const unsigned char *data, unsigned int length) {
  return (unsigned int)crc32(0UL, data, length);
}

#ifdef __cplusplus
}
#endif

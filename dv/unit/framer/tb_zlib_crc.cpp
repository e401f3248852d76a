#include <zlib.h>

#include <cstdint>
#include <vector>

#include "svdpi.h"

// zlib crc32 continued from crc over the first count bytes of an open byte array
extern "C" uint32_t tb_zlib_crc32(uint32_t crc, const svOpenArrayHandle data, uint32_t count) {
  std::vector<unsigned char> bytes(count);
  for (uint32_t i = 0; i < count; i++) {
    bytes[i] = *static_cast<const unsigned char *>(svGetArrElemPtr1(data, static_cast<int>(i)));
  }
  return static_cast<uint32_t>(crc32(static_cast<uLong>(crc), bytes.data(), static_cast<uInt>(count)));
}

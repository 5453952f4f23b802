#include "ppl_model.h"

#define CRC32C_POLY_REFLECTED 0x82f63b78u

unsigned ppl_crc32c_update(unsigned crc, const unsigned char *data, unsigned long length)
{
  unsigned long i;
  int bit;
  crc = ~crc;
  for (i = 0; i < length; i++) {
    crc ^= data[i];
    for (bit = 0; bit < 8; bit++) {
      crc = (crc >> 1) ^ (CRC32C_POLY_REFLECTED & (0u - (crc & 1u)));
    }
  }
  return ~crc;
}

unsigned ppl_crc32c(const unsigned char *data, unsigned long length)
{
  return ppl_crc32c_update(0, data, length);
}

#include <stdint.h>

#ifdef __cplusplus
extern "C"
#endif
uint32_t crc32c_ref_byte(uint32_t crc, uint8_t byte);

/* bitwise crc-32c, reflected, polynomial 0x82f63b78 */
uint32_t crc32c_ref_byte(uint32_t crc, uint8_t byte)
{
    crc ^= byte;
    for (int bit = 0; bit < 8; bit++)
        crc = (crc >> 1) ^ ((crc & 1u) ? 0x82f63b78u : 0u);
    return crc;
}

/* Bitwise CRC-32 (zlib) over 64-bit words, least significant byte first */

#include <stdint.h>

/* Verilator builds this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

static uint32_t crc_register = 0xFFFFFFFFu;

static void update_byte(uint8_t byte) {
  crc_register ^= byte;
  for (int bit = 0; bit < 8; bit++) {
    crc_register = (crc_register & 1u) ? (crc_register >> 1) ^ 0xEDB88320u : crc_register >> 1;
  }
}

void crc_bitwise_reset(void) { crc_register = 0xFFFFFFFFu; }

void crc_bitwise_push(unsigned long long word) {
  for (int byte = 0; byte < 8; byte++) update_byte((uint8_t)(word >> (8 * byte)));
}

unsigned int crc_bitwise_value(void) { return ~crc_register; }

/* Check value of "123456789" */
int crc_bitwise_selftest(void) {
  const char *text = "123456789";
  crc_bitwise_reset();
  for (int i = 0; text[i] != 0; i++) update_byte((uint8_t)text[i]);
  return crc_bitwise_value() == 0xCBF43926u;
}

#ifdef __cplusplus
}
#endif

/* CRC-32 (IEEE 802.3, reflected, polynomial 0xEDB88320) of the ASCII string "123456789",
 * bit by bit and with a 256-entry table built at run time. The standard check value of this
 * CRC is 0xCBF43926. */
#include <stdint.h>

static const char msg[] = "123456789";
static uint32_t table[256];

static uint32_t crc_bitwise(const char* p, int n) {
  uint32_t c = 0xffffffffu;
  for (int i = 0; i < n; i++) {
    c ^= (uint8_t)p[i];
    for (int b = 0; b < 8; b++) c = (c >> 1) ^ (0xedb88320u & (0u - (c & 1u)));
  }
  return ~c;
}

static uint32_t crc_table(const char* p, int n) {
  uint32_t c = 0xffffffffu;
  for (int i = 0; i < n; i++) c = table[(c ^ (uint8_t)p[i]) & 0xffu] ^ (c >> 8);
  return ~c;
}

int main(void) {
  for (uint32_t i = 0; i < 256; i++) {
    uint32_t c = i;
    for (int b = 0; b < 8; b++) c = (c & 1u) ? (c >> 1) ^ 0xedb88320u : c >> 1;
    table[i] = c;
  }
  if (crc_bitwise(msg, 9) != 0xcbf43926u) return 1;
  if (crc_table(msg, 9) != 0xcbf43926u) return 2;
  return 0;
}

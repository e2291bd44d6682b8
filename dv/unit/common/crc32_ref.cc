// Table-driven CRC-32 (zlib) reference over DPI

#include <cstddef>
#include <cstdint>
#include <vector>

namespace {

uint32_t table[256];
bool table_ready = false;
std::vector<uint8_t> stream;

void build_table() {
  for (uint32_t n = 0; n < 256; n++) {
    uint32_t c = n;
    for (int k = 0; k < 8; k++) {
      c = (c & 1) ? 0xEDB88320u ^ (c >> 1) : c >> 1;
    }
    table[n] = c;
  }
  table_ready = true;
}

// Raw register update, no pre- or post-inversion
uint32_t update(uint32_t crc, const uint8_t* bytes, size_t length) {
  if (!table_ready) build_table();
  for (size_t i = 0; i < length; i++) {
    crc = table[(crc ^ bytes[i]) & 0xFF] ^ (crc >> 8);
  }
  return crc;
}

}  // namespace

extern "C" {

// Standard check value of CRC-32 over "123456789"
int crc32_ref_selftest() {
  const uint8_t text[] = {'1', '2', '3', '4', '5', '6', '7', '8', '9'};
  return (~update(0xFFFFFFFFu, text, sizeof text)) == 0xCBF43926u;
}

unsigned int crc32_ref_word(unsigned int crc, unsigned long long word) {
  uint8_t bytes[8];
  for (int i = 0; i < 8; i++) bytes[i] = (word >> (8 * i)) & 0xFF;
  return update(crc, bytes, 8);
}

void crc32_ref_stream_reset() { stream.clear(); }

void crc32_ref_stream_push(unsigned long long word) {
  for (int i = 0; i < 8; i++) stream.push_back((word >> (8 * i)) & 0xFF);
}

// Whole stream from scratch, as zlib.crc32 would return it
unsigned int crc32_ref_stream_crc() {
  return ~update(0xFFFFFFFFu, stream.data(), stream.size());
}
}

#include <stdint.h>

#define BYTES 1024

static uint8_t buffer[BYTES];
uint64_t checksum_result[4];

static void fill(uint8_t *data, int count)
{
    uint64_t x = 0x2545f4914f6cdd1dull;
    for (int i = 0; i < count; i++) {
        x ^= x << 13;
        x ^= x >> 7;
        x ^= x << 17;
        data[i] = (uint8_t)(x >> 24);
    }
}

static uint32_t adler32(const uint8_t *data, int count)
{
    uint32_t a = 1;
    uint32_t b = 0;
    for (int i = 0; i < count; i++) {
        a = (a + data[i]) % 65521;
        b = (b + a) % 65521;
    }
    return (b << 16) | a;
}

static uint32_t crc32(const uint8_t *data, int count)
{
    uint32_t crc = 0xffffffffu;
    for (int i = 0; i < count; i++) {
        crc ^= data[i];
        for (int bit = 0; bit < 8; bit++)
            crc = (crc >> 1) ^ (0xedb88320u & -(crc & 1u));
    }
    return ~crc;
}

static uint64_t fnv1a(const uint8_t *data, int count)
{
    uint64_t hash = 0xcbf29ce484222325ull;
    for (int i = 0; i < count; i++) {
        hash ^= data[i];
        hash *= 0x100000001b3ull;
    }
    return hash;
}

static uint64_t fletcher64(const uint8_t *data, int count)
{
    uint64_t low = 0;
    uint64_t high = 0;
    for (int i = 0; i + 4 <= count; i += 4) {
        uint32_t word = (uint32_t)data[i] | ((uint32_t)data[i + 1] << 8) |
                        ((uint32_t)data[i + 2] << 16) | ((uint32_t)data[i + 3] << 24);
        low = (low + word) % 0xffffffffull;
        high = (high + low) % 0xffffffffull;
    }
    return (high << 32) | low;
}

int main(void)
{
    fill(buffer, BYTES);
    checksum_result[0] = adler32(buffer, BYTES);
    checksum_result[1] = crc32(buffer, BYTES / 4);
    checksum_result[2] = fnv1a(buffer, BYTES);
    checksum_result[3] = fletcher64(buffer, BYTES);
    return 0;
}

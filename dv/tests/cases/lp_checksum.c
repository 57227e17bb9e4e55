#include "common.h"

#define BYTES 1024
#define PASSES 3

static u8 buffer[BYTES];

/* adler-32 over a buffer, with the modulo taken once per block */
__attribute__((noinline)) static u32 adler32(const u8 *data, u32 count)
{
  u32 a = 1;
  u32 b = 0;
  while (count > 0) {
    u32 chunk = count < 512 ? count : 512;
    count -= chunk;
    for (u32 i = 0; i < chunk; i++) {
      a += data[i];
      b += a;
    }
    data += chunk;
    a %= 65521u;
    b %= 65521u;
  }
  return (b << 16) | a;
}

/* ones' complement sum of 16-bit words, as in the internet checksum */
__attribute__((noinline)) static u16 inet_sum(const u8 *data, u32 count)
{
  u32 sum = 0;
  for (u32 i = 0; i + 1 < count; i += 2)
    sum += (u32)data[i] << 8 | data[i + 1];
  while (sum >> 16)
    sum = (sum & 0xffff) + (sum >> 16);
  return (u16)~sum;
}

static u32 adler_reference(const u8 *data, u32 count)
{
  u32 a = 1;
  u32 b = 0;
  for (u32 i = 0; i < count; i++) {
    a = (a + data[i]) % 65521u;
    b = (b + a) % 65521u;
  }
  return (b << 16) | a;
}

int main(void)
{
  u32 seed = 0x1234567u;
  int errors = 0;
  u32 total = 0;

  for (u32 i = 0; i < BYTES; i++)
    buffer[i] = (u8)(lcg_next(&seed) >> 24);

  for (int pass = 0; pass < PASSES; pass++) {
    total += adler32(buffer, BYTES);
    total += inet_sum(buffer, BYTES);
    buffer[pass * 7] ^= 0x5a;
  }
  sink(total);

  errors += adler32(buffer, 300) != adler_reference(buffer, 300);
  return errors;
}

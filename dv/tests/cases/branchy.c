#include "common.h"

#define COUNT 400

static u32 values[COUNT];
static u32 table[64];

__attribute__((noinline)) static u32 classify(u32 value)
{
  u32 score = 0;
  if (value & 1)
    score += 3;
  if ((value >> 3) & 1)
    score ^= 5;
  if (value < 0x40000000u)
    score += 7;
  else if (value < 0x90000000u)
    score -= 1;
  if ((value & 0xf0) == 0x30)
    score <<= 1;
  return score;
}

__attribute__((noinline)) static int search(const u32 *sorted, int count, u32 key)
{
  int low = 0;
  int high = count - 1;
  while (low <= high) {
    int mid = (low + high) >> 1;
    if (sorted[mid] == key)
      return mid;
    if (sorted[mid] < key)
      low = mid + 1;
    else
      high = mid - 1;
  }
  return -1;
}

int main(void)
{
  u32 seed = 0xc0ffee;
  u32 total = 0;
  u32 runs = 0;
  u32 state = 0;
  int errors = 0;

  for (int i = 0; i < COUNT; i++)
    values[i] = lcg_next(&seed);

  /* data-dependent branches */
  for (int i = 0; i < COUNT; i++) {
    total += classify(values[i]);
    if (values[i] > values[(i + 1) % COUNT])
      runs++;
  }

  /* small state machine */
  for (int i = 0; i < COUNT; i++) {
    u32 bit = (values[i] >> 17) & 1;
    if (state == 0)
      state = bit ? 1 : 0;
    else if (state == 1)
      state = bit ? 2 : 0;
    else
      state = bit ? 2 : 1;
    total += state;
  }

  /* binary search over a sorted table */
  for (int i = 0; i < 64; i++)
    table[i] = (u32)i * 37u;
  for (int i = 0; i < 64; i++) {
    u32 key = (values[i] >> 24) * 9u;
    int found = search(table, 64, key);
    if (found >= 0 && table[found] != key)
      errors++;
    if (found < 0 && key % 37u == 0 && key < 64u * 37u)
      errors++;
  }

  sink(total);
  sink(runs);
  return errors;
}

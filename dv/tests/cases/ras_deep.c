#include "common.h"

__attribute__((noinline)) static u32 leaf(u32 value)
{
  return value * 5 + 1;
}

/* every level past the return stack depth also calls and returns from a leaf */
__attribute__((noinline)) static u32 descend(u32 depth, u32 limit)
{
  u32 value = depth;
  if (depth > 32)
    value = leaf(value);
  if (depth < limit)
    value ^= descend(depth + 1, limit);
  if (depth > 30)
    value += leaf(depth);
  return value;
}

static u32 descend_reference(u32 depth, u32 limit)
{
  u32 value = depth;
  if (depth > 32)
    value = value * 5 + 1;
  if (depth < limit)
    value ^= descend_reference(depth + 1, limit);
  if (depth > 30)
    value += depth * 5 + 1;
  return value;
}

int main(void)
{
  int errors = 0;
  u32 seed = 99;

  /* depths on both sides of 32, and far past it */
  for (u32 limit = 24; limit <= 72; limit += 8)
    errors += descend(1, limit) != descend_reference(1, limit);
  for (int i = 0; i < 4; i++) {
    u32 limit = 20 + (lcg_next(&seed) >> 26);
    errors += descend(1, limit) != descend_reference(1, limit);
  }
  return errors;
}

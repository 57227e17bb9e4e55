#include "common.h"

__attribute__((noinline)) static u64 depth_mix(u32 depth)
{
  if (depth == 0)
    return 1;
  u64 inner = depth_mix(depth - 1);
  return (inner ^ depth) * 3;
}

__attribute__((noinline)) static u32 fib(u32 n)
{
  if (n < 2)
    return n;
  return fib(n - 1) + fib(n - 2);
}

__attribute__((noinline)) static u32 walk_b(u32 n);

__attribute__((noinline)) static u32 walk_a(u32 n)
{
  if (n == 0)
    return 0;
  return (walk_b(n - 1) ^ 1) + 1;
}

__attribute__((noinline)) static u32 walk_b(u32 n)
{
  if (n == 0)
    return 0;
  return (walk_a(n - 1) ^ 2) + 2;
}

int main(void)
{
  int errors = 0;
  u64 reference = 1;
  u32 walk_ref = 0;

  /* 40 and 48 nested calls overflow a 32-entry return stack */
  for (u32 d = 1; d <= 40; d++)
    reference = (reference ^ d) * 3;
  errors += depth_mix(40) != reference;
  sink(depth_mix(48));

  errors += fib(12) != 144;

  for (u32 n = 1; n <= 45; n++)
    walk_ref = (n & 1) == (45 & 1) ? (walk_ref ^ 1) + 1 : (walk_ref ^ 2) + 2;
  errors += walk_a(45) != walk_ref;

  return errors;
}

#ifndef COMMON_H
#define COMMON_H

typedef unsigned long u64;
typedef long i64;
typedef unsigned int u32;
typedef int i32;
typedef unsigned short u16;
typedef unsigned char u8;
typedef signed char i8;

static inline u32 lcg_next(u32 *state)
{
  *state = *state * 1664525u + 1013904223u;
  return *state;
}

/* keep results live without a store the compiler can drop */
static inline void sink(u64 value)
{
  __asm__ volatile("" : : "r"(value));
}

#endif

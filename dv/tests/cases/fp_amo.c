#include "common.h"

static float samples_f[16];
static double samples_d[16];
static volatile u32 counter_w;
static volatile u64 counter_d;
static u32 lock_word;
static volatile i64 divisor = 321;
static volatile u32 divisor_w = 7;

__attribute__((noinline)) static double poly(double x)
{
  return __builtin_fma(__builtin_fma(x, 0.5, -1.25), x, 3.0);
}

__attribute__((noinline)) static float norm2(const float *v, int count)
{
  float sum = 0.0f;
  for (int i = 0; i < count; i++)
    sum = __builtin_fmaf(v[i], v[i], sum);
  return __builtin_sqrtf(sum);
}

__attribute__((noinline)) static u64 fp_misc(double a, double b)
{
  u64 bits;
  u64 cls;
  float narrow = (float)a;
  double wide = (double)narrow;

  __asm__ volatile("fmv.x.d %0, %1" : "=r"(bits) : "f"(a / b));
  __asm__ volatile("fclass.d %0, %1" : "=r"(cls) : "f"(b));
  bits ^= cls;
  bits += (u64)(i64)__builtin_copysign(wide, -1.0);
  bits += (u64)__builtin_fmin(a, b) + (u64)__builtin_fmax(a, b);
  bits += a < b;
  bits += a <= b;
  bits += a == b;
  bits += (u32)(i32)__builtin_fabsf(narrow);
  bits += (u64)(b * 1000.0);
  return bits;
}

__attribute__((noinline)) static u32 amo_mix(void)
{
  u32 old;
  u32 result = 0;

  __atomic_fetch_add(&counter_w, 3, __ATOMIC_SEQ_CST);
  __atomic_fetch_xor(&counter_w, 0x55, __ATOMIC_ACQUIRE);
  __atomic_fetch_or(&counter_w, 0x100, __ATOMIC_RELEASE);
  __atomic_fetch_and(&counter_w, 0xfff, __ATOMIC_RELAXED);
  result += __atomic_exchange_n(&counter_w, 9, __ATOMIC_ACQ_REL);
  __atomic_fetch_add(&counter_d, 5, __ATOMIC_SEQ_CST);

  __asm__ volatile("amomax.w %0, %2, %1" : "=r"(old), "+A"(counter_w) : "r"(40u));
  result += old;
  __asm__ volatile("amominu.w %0, %2, %1" : "=r"(old), "+A"(counter_w) : "r"(17u));
  result += old;

  /* lr/sc spin lock */
  u32 expected = 0;
  while (!__atomic_compare_exchange_n(&lock_word, &expected, 1, 0, __ATOMIC_ACQUIRE, __ATOMIC_RELAXED))
    expected = 0;
  __atomic_store_n(&lock_word, 0, __ATOMIC_RELEASE);
  return result + counter_w;
}

int main(void)
{
  int errors = 0;
  u64 total = 0;
  u64 scratch;

  /* csr access and fences */
  __asm__ volatile("csrw mscratch, %0" : : "r"(0x1234ul));
  __asm__ volatile("csrrs %0, mscratch, %1" : "=r"(scratch) : "r"(0x10ul));
  __asm__ volatile("csrrci %0, mscratch, 4" : "=r"(scratch));
  __asm__ volatile("csrrwi zero, fflags, 0");
  __asm__ volatile("fence rw, rw");
  __asm__ volatile("fence.i");
  errors += scratch != (0x1234ul | 0x10ul);

  for (int i = 0; i < 16; i++) {
    samples_f[i] = (float)i * 0.75f - 2.0f;
    samples_d[i] = (double)(i * i) / 7.0;
  }

  for (int round = 0; round < 12; round++) {
    double x = samples_d[round] + 0.125 * round;
    total += (u64)(i64)poly(x);
    total += (u64)norm2(samples_f, 16 - round);
    total += fp_misc(x + 1.0, samples_d[15 - round] + 0.5);
    total += amo_mix();
    total += (u64)((i64)round * 1234567 / divisor) + (u64)((u64)round * 99u % (u64)divisor);
    total += (u32)((i32)round * -4567 / (i32)divisor_w) + (u32)round * 99u % divisor_w;
  }

  errors += counter_d != 60;
  sink(total);
  return errors;
}

#include "common.h"

#define N 48

static u8 src_bytes[256];
static u8 dst_bytes[256];
static i32 vec_a[N];
static i32 vec_b[N];
static i32 sort_buf[N];
static i32 mat_a[8][8];
static i32 mat_b[8][8];
static i32 mat_c[8][8];

__attribute__((noinline)) static void fill_bytes(u8 *dst, u8 value, u32 count)
{
  for (u32 i = 0; i < count; i++)
    dst[i] = value;
}

__attribute__((noinline)) static void copy_bytes(u8 *dst, const u8 *src, u32 count)
{
  for (u32 i = 0; i < count; i++)
    dst[i] = src[i];
}

__attribute__((noinline)) static void copy_words(u64 *dst, const u64 *src, u32 count)
{
  while (count--)
    *dst++ = *src++;
}

__attribute__((noinline)) static i64 dot(const i32 *a, const i32 *b, u32 count)
{
  i64 sum = 0;
  for (u32 i = 0; i < count; i++)
    sum += (i64)a[i] * b[i];
  return sum;
}

__attribute__((noinline)) static void bubble_sort(i32 *data, u32 count)
{
  for (u32 i = 0; i + 1 < count; i++) {
    int swapped = 0;
    for (u32 j = 0; j + 1 < count - i; j++) {
      if (data[j] > data[j + 1]) {
        i32 tmp = data[j];
        data[j] = data[j + 1];
        data[j + 1] = tmp;
        swapped = 1;
      }
    }
    if (!swapped)
      break;
  }
}

__attribute__((noinline)) static void mat_mul(void)
{
  for (int i = 0; i < 8; i++)
    for (int j = 0; j < 8; j++) {
      i32 sum = 0;
      for (int k = 0; k < 8; k++)
        sum += mat_a[i][k] * mat_b[k][j];
      mat_c[i][j] = sum;
    }
}

int main(void)
{
  u32 seed = 12345;
  int errors = 0;

  /* byte loops */
  for (u32 i = 0; i < sizeof(src_bytes); i++)
    src_bytes[i] = (u8)lcg_next(&seed);
  fill_bytes(dst_bytes, 0x5a, 200);
  copy_bytes(dst_bytes + 3, src_bytes + 1, 150);
  copy_words((u64 *)dst_bytes + 24, (const u64 *)src_bytes, 8);
  for (u32 i = 0; i < 150; i++)
    errors += dst_bytes[i + 3] != src_bytes[i + 1];

  /* dot product */
  i64 expect = 0;
  for (u32 i = 0; i < N; i++) {
    vec_a[i] = (i32)(lcg_next(&seed) >> 20) - 2048;
    vec_b[i] = (i32)i - 20;
    expect += (i64)vec_a[i] * vec_b[i];
  }
  errors += dot(vec_a, vec_b, N) != expect;

  /* bubble sort */
  for (u32 i = 0; i < N; i++)
    sort_buf[i] = (i32)(lcg_next(&seed) >> 16);
  bubble_sort(sort_buf, N);
  for (u32 i = 0; i + 1 < N; i++)
    errors += sort_buf[i] > sort_buf[i + 1];

  /* nested loops */
  for (int i = 0; i < 8; i++)
    for (int j = 0; j < 8; j++) {
      mat_a[i][j] = i + j;
      mat_b[i][j] = i == j ? 2 : 0;
    }
  mat_mul();
  for (int i = 0; i < 8; i++)
    for (int j = 0; j < 8; j++)
      errors += mat_c[i][j] != 2 * (i + j);

  return errors;
}

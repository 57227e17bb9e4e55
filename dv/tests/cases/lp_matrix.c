#include "common.h"

#define SIZE 8
#define ROUNDS 4

static i32 mat_a[SIZE][SIZE];
static i32 mat_b[SIZE][SIZE];
static i32 mat_c[SIZE][SIZE];

/* fixed-point multiply with saturation, kept out of line */
__attribute__((noinline)) static i32 mul_q8(i32 a, i32 b)
{
  i64 product = ((i64)a * b) >> 8;
  if (product > 0x7fffffff)
    return 0x7fffffff;
  if (product < -0x7fffffff)
    return -0x7fffffff;
  return (i32)product;
}

__attribute__((noinline)) static void multiply(void)
{
  for (int i = 0; i < SIZE; i++)
    for (int j = 0; j < SIZE; j++) {
      i32 sum = 0;
      for (int k = 0; k < SIZE; k++)
        sum += mul_q8(mat_a[i][k], mat_b[k][j]);
      mat_c[i][j] = sum;
    }
}

int main(void)
{
  int errors = 0;

  for (int i = 0; i < SIZE; i++)
    for (int j = 0; j < SIZE; j++) {
      mat_a[i][j] = (i * 3 + j) << 8;
      mat_b[i][j] = i == j ? 2 << 8 : 0;
    }

  for (int round = 0; round < ROUNDS; round++) {
    multiply();
    for (int i = 0; i < SIZE; i++)
      for (int j = 0; j < SIZE; j++)
        errors += mat_c[i][j] != 2 * ((i * 3 + j) << 8);
  }
  return errors;
}

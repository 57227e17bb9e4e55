#include "common.h"

#define COUNT 2150
#define CUTOFF 12
#define LOOKUPS 1000

static u32 keys[COUNT];
static u32 work[COUNT];
static u32 merged[COUNT];

__attribute__((noinline)) static void insertion_sort(u32 *data, int low, int high)
{
  for (int i = low + 1; i <= high; i++) {
    u32 value = data[i];
    int j = i - 1;
    while (j >= low && data[j] > value) {
      data[j + 1] = data[j];
      j--;
    }
    data[j + 1] = value;
  }
}

static inline void swap(u32 *a, u32 *b)
{
  u32 t = *a;
  *a = *b;
  *b = t;
}

__attribute__((noinline)) static void quick_sort(u32 *data, int low, int high)
{
  while (high - low > CUTOFF) {
    int mid = low + ((high - low) >> 1);

    /* median of three */
    if (data[mid] < data[low])
      swap(&data[mid], &data[low]);
    if (data[high] < data[low])
      swap(&data[high], &data[low]);
    if (data[high] < data[mid])
      swap(&data[high], &data[mid]);
    u32 pivot = data[mid];

    int i = low - 1;
    int j = high + 1;
    for (;;) {
      do
        i++;
      while (data[i] < pivot);
      do
        j--;
      while (data[j] > pivot);
      if (i >= j)
        break;
      swap(&data[i], &data[j]);
    }

    /* recurse into the smaller side */
    if (j - low < high - j) {
      quick_sort(data, low, j);
      low = j + 1;
    } else {
      quick_sort(data, j + 1, high);
      high = j;
    }
  }
  insertion_sort(data, low, high);
}

__attribute__((noinline)) static void merge_halves(const u32 *src, u32 *dst, int count)
{
  int half = count / 2;
  int i = 0;
  int j = half;
  int k = 0;
  while (i < half && j < count)
    dst[k++] = src[i] <= src[j] ? src[i++] : src[j++];
  while (i < half)
    dst[k++] = src[i++];
  while (j < count)
    dst[k++] = src[j++];
}

__attribute__((noinline)) static int lower_bound(const u32 *sorted, int count, u32 key)
{
  int low = 0;
  int high = count;
  while (low < high) {
    int mid = (low + high) >> 1;
    if (sorted[mid] < key)
      low = mid + 1;
    else
      high = mid;
  }
  return low;
}

int main(void)
{
  u32 seed = 0x2545f491u;
  int errors = 0;

  for (int i = 0; i < COUNT; i++)
    keys[i] = lcg_next(&seed) >> 8;

  /* sort each half, then merge */
  for (int i = 0; i < COUNT; i++)
    work[i] = keys[i];
  quick_sort(work, 0, COUNT / 2 - 1);
  quick_sort(work, COUNT / 2, COUNT - 1);
  merge_halves(work, merged, COUNT);
  for (int i = 1; i < COUNT; i++)
    errors += merged[i - 1] > merged[i];

  /* the sorted copy holds every key */
  u32 hits = 0;
  for (int i = 0; i < LOOKUPS; i++) {
    u32 key = i & 1 ? keys[(i * 7) % COUNT] : lcg_next(&seed) >> 8;
    int at = lower_bound(merged, COUNT, key);
    if (at < COUNT && merged[at] == key)
      hits++;
    else if (i & 1)
      errors++;
  }
  errors += hits < LOOKUPS / 2;

  /* nearly sorted input takes the insertion path hard */
  for (int i = 0; i < COUNT; i++)
    work[i] = merged[i] + ((lcg_next(&seed) >> 29) << 6);
  quick_sort(work, 0, COUNT - 1);
  for (int i = 1; i < COUNT; i++)
    errors += work[i - 1] > work[i];

  return errors;
}

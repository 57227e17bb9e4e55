#include "common.h"

#define PASSES 4
#define COUNT_E 34
#define WORDS 63

static const char text[] =
    "the fetch target queue holds each block until commit, and the predictors "
    "train from it in order. a block ends at a predicted-taken branch or at the "
    "end of its window; the next block starts at the target. when the backend "
    "resolves a branch the wrong way, every younger block is discarded, history "
    "is repaired, and fetch starts again at the right address.";

__attribute__((noinline)) static u32 length_of(const char *s)
{
  const char *p = s;
  while (*p)
    p++;
  return (u32)(p - s);
}

__attribute__((noinline)) static u32 count_char(const char *s, char c)
{
  u32 n = 0;
  for (; *s; s++)
    n += *s == c;
  return n;
}

__attribute__((noinline)) static u32 count_words(const char *s)
{
  u32 words = 0;
  int inside = 0;
  for (; *s; s++) {
    int letter = (*s >= 'a' && *s <= 'z') || *s == '-';
    words += letter && !inside;
    inside = letter;
  }
  return words;
}

int main(void)
{
  int errors = 0;
  for (int pass = 0; pass < PASSES; pass++) {
    errors += length_of(text) != sizeof(text) - 1;
    errors += count_char(text, 'e') != COUNT_E;
    errors += count_words(text) != WORDS;
  }
  return errors;
}

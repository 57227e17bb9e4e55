#include "common.h"

#define TEXT_BYTES 3200
#define HASH_BITS 10
#define HASH_SIZE (1 << HASH_BITS)
#define WINDOW 1024
#define MIN_MATCH 3
#define MAX_MATCH 34
#define MAX_CHAIN 8
#define TABLE_SLOTS 512

static const char *const words[] = {
  "fetch", "block", "branch", "target", "queue", "the", "of", "and", "predict",
  "cache", "line", "way", "miss", "history", "table", "tag", "return", "stack",
};

static u8 text[TEXT_BYTES];
static u8 packed[TEXT_BYTES * 2];
static u8 unpacked[TEXT_BYTES];
static u16 head[HASH_SIZE];
static u16 chain[TEXT_BYTES];

/* open-addressing word counts */
static const char *slot_word[TABLE_SLOTS];
static u32 slot_count[TABLE_SLOTS];

__attribute__((noinline)) static u32 build_text(u32 seed)
{
  u32 length = 0;
  while (length < TEXT_BYTES - 16) {
    const char *word = words[(lcg_next(&seed) >> 20) % (sizeof(words) / sizeof(words[0]))];
    while (*word)
      text[length++] = (u8)*word++;
    text[length++] = (lcg_next(&seed) >> 28) == 0 ? '\n' : ' ';
  }
  return length;
}

static inline u32 hash3(const u8 *p)
{
  return ((p[0] << 10) ^ (p[1] << 5) ^ p[2]) & (HASH_SIZE - 1);
}

/* literal runs as (0, count, bytes), matches as (length, distance low, distance high) */
__attribute__((noinline)) static u32 compress(u32 length)
{
  u32 out = 0;
  u32 pos = 0;
  u32 literal_start = 0;

  for (u32 i = 0; i < HASH_SIZE; i++)
    head[i] = 0xffff;

  while (pos < length) {
    u32 best_length = 0;
    u32 best_distance = 0;
    if (pos + MIN_MATCH <= length) {
      u32 h = hash3(&text[pos]);
      u32 candidate = head[h];
      int budget = MAX_CHAIN;
      while (candidate != 0xffff && pos - candidate <= WINDOW && budget-- > 0) {
        u32 n = 0;
        while (n < MAX_MATCH && pos + n < length && text[candidate + n] == text[pos + n])
          n++;
        if (n > best_length) {
          best_length = n;
          best_distance = pos - candidate;
        }
        candidate = chain[candidate];
      }
      chain[pos] = (u16)head[h];
      head[h] = (u16)pos;
    }

    if (best_length >= MIN_MATCH || pos - literal_start == 254 || pos + 1 == length) {
      u32 literals = pos - literal_start + (best_length < MIN_MATCH);
      if (literals > 0) {
        packed[out++] = 0;
        packed[out++] = (u8)literals;
        for (u32 k = 0; k < literals; k++)
          packed[out++] = text[literal_start + k];
      }
      if (best_length >= MIN_MATCH) {
        packed[out++] = (u8)best_length;
        packed[out++] = (u8)best_distance;
        packed[out++] = (u8)(best_distance >> 8);
        for (u32 k = 1; k < best_length; k++) {
          u32 at = pos + k;
          if (at + MIN_MATCH <= length) {
            u32 h = hash3(&text[at]);
            chain[at] = head[h];
            head[h] = (u16)at;
          }
        }
        pos += best_length;
      } else {
        pos++;
      }
      literal_start = pos;
    } else {
      pos++;
    }
  }
  return out;
}

__attribute__((noinline)) static u32 expand(u32 packed_length)
{
  u32 in = 0;
  u32 out = 0;
  while (in < packed_length) {
    u32 code = packed[in++];
    if (code == 0) {
      u32 count = packed[in++];
      while (count--)
        unpacked[out++] = packed[in++];
    } else {
      u32 distance = packed[in] | (packed[in + 1] << 8);
      in += 2;
      while (code--) {
        unpacked[out] = unpacked[out - distance];
        out++;
      }
    }
  }
  return out;
}

static int same_word(const char *word, const u8 *p, u32 n)
{
  for (u32 i = 0; i < n; i++)
    if (word[i] != (char)p[i])
      return 0;
  return word[n] == 0;
}

/* count words of the text in a table keyed by the word strings */
__attribute__((noinline)) static u32 count_words(u32 length)
{
  u32 distinct = 0;
  u32 start = 0;
  for (u32 i = 0; i <= length; i++) {
    if (i < length && text[i] != ' ' && text[i] != '\n')
      continue;
    u32 n = i - start;
    if (n > 0) {
      u32 h = 2166136261u;
      for (u32 k = 0; k < n; k++)
        h = (h ^ text[start + k]) * 16777619u;
      u32 slot = h & (TABLE_SLOTS - 1);
      while (slot_word[slot] && !same_word(slot_word[slot], &text[start], n))
        slot = (slot + 1) & (TABLE_SLOTS - 1);
      if (!slot_word[slot]) {
        for (u32 w = 0; w < sizeof(words) / sizeof(words[0]); w++)
          if (same_word(words[w], &text[start], n))
            slot_word[slot] = words[w];
        distinct++;
      }
      slot_count[slot]++;
    }
    start = i + 1;
  }
  return distinct;
}

int main(void)
{
  int errors = 0;
  u32 length = build_text(0x9e3779b9u);

  u32 packed_length = compress(length);
  errors += packed_length >= length;
  errors += expand(packed_length) != length;
  for (u32 i = 0; i < length; i++)
    errors += unpacked[i] != text[i];

  errors += count_words(length) != sizeof(words) / sizeof(words[0]);
  return errors;
}

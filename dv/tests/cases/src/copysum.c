/* Memory copy, checksum and a little floating point */
#include <stdint.h>

#define WORDS 256

static uint64_t source[WORDS];
static uint64_t target[WORDS];
static uint8_t bytes[300];
static double samples[64];

static uint64_t mix(uint64_t x)
{
  x ^= x >> 29;
  x *= 0xbf58476d1ce4e5b9ull;
  x ^= x >> 32;
  return x;
}

static void copy_words(uint64_t *to, const uint64_t *from, int count)
{
  for (int i = 0; i < count; i++)
    to[i] = from[i];
}

static void copy_bytes(volatile uint8_t *to, const volatile uint8_t *from, int count)
{
  for (int i = 0; i < count; i++)
    to[i] = from[i];
}

int main(void)
{
  uint64_t sum = 0;

  for (int i = 0; i < WORDS; i++)
    source[i] = mix(i + 1);
  copy_words(target, source, WORDS);
  for (int i = 0; i < WORDS; i++)
    sum = (sum << 1 | sum >> 63) ^ target[i];

  /* unaligned byte copy within one buffer, overlapping granules */
  for (int i = 0; i < 100; i++)
    bytes[i] = (uint8_t)sum + i;
  copy_bytes(bytes + 103, bytes + 1, 96);
  for (int i = 0; i < 200; i++)
    sum += bytes[i] * (uint64_t)(i + 7);

  /* FP sets fflags (inexact) and dirties mstatus.FS */
  double acc = 0.0;
  for (int i = 0; i < 64; i++) {
    samples[i] = (double)(int64_t)(target[i] & 0xffff) / 3.0;
    acc += samples[i] * samples[i];
  }
  sum ^= (uint64_t)acc;

  return (int)(sum ^ (sum >> 32));
}

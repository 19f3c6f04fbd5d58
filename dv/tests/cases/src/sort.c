/* Insertion sort and quicksort of pseudo-random keys */
#include <stdint.h>

#define KEYS 120

static int64_t keys[KEYS];
static int32_t small[KEYS];

static void quicksort(int64_t *a, int lo, int hi)
{
  while (lo < hi) {
    int64_t pivot = a[(lo + hi) / 2];
    int i = lo, j = hi;
    while (i <= j) {
      while (a[i] < pivot)
        i++;
      while (a[j] > pivot)
        j--;
      if (i <= j) {
        int64_t t = a[i];
        a[i] = a[j];
        a[j] = t;
        i++;
        j--;
      }
    }
    if (j - lo < hi - i) {
      quicksort(a, lo, j);
      lo = i;
    } else {
      quicksort(a, i, hi);
      hi = j;
    }
  }
}

static void insertion(int32_t *a, int count)
{
  for (int i = 1; i < count; i++) {
    int32_t v = a[i];
    int j = i - 1;
    while (j >= 0 && a[j] > v) {
      a[j + 1] = a[j];
      j--;
    }
    a[j + 1] = v;
  }
}

int main(void)
{
  uint64_t x = 88172645463325252ull;
  for (int i = 0; i < KEYS; i++) {
    x ^= x << 13;
    x ^= x >> 7;
    x ^= x << 17;
    keys[i] = (int64_t)x;
    small[i] = (int32_t)(x >> 40);
  }

  quicksort(keys, 0, KEYS - 1);
  insertion(small, 64);

  int bad = 0;
  for (int i = 1; i < KEYS; i++)
    bad += keys[i - 1] > keys[i];
  for (int i = 1; i < 64; i++)
    bad += small[i - 1] > small[i];
  return bad ? -1 : (int)(keys[0] ^ keys[KEYS - 1] ^ small[0]);
}

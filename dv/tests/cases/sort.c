/* Insertion sort of 64 pseudo-random words (a linear congruential sequence). Checks that
 * the result is ordered and that the sum and XOR of the elements are unchanged. */
#include <stdint.h>

#define N 64

static int32_t data[N];

int main(void) {
  uint32_t x = 12345u;
  uint32_t sum = 0;
  uint32_t xr = 0;
  for (int i = 0; i < N; i++) {
    x = x * 1103515245u + 12345u;
    data[i] = (int32_t)x;
    sum += x;
    xr ^= x;
  }
  for (int i = 1; i < N; i++) {
    int32_t v = data[i];
    int j = i - 1;
    while (j >= 0 && data[j] > v) {
      data[j + 1] = data[j];
      j--;
    }
    data[j + 1] = v;
  }
  for (int i = 1; i < N; i++) {
    if (data[i - 1] > data[i]) return 1;
  }
  for (int i = 0; i < N; i++) {
    sum -= (uint32_t)data[i];
    xr ^= (uint32_t)data[i];
  }
  if (sum != 0) return 2;
  if (xr != 0) return 3;
  return 0;
}

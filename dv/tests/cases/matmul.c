/* 8x8 integer matrix multiply C = A * B. Checks against identities that hold for any
 * correct product: A * I = A, and the sum of all elements of C equals the dot product of
 * A's column sums with B's row sums. */
#include <stdint.h>

#define N 8

static int32_t a[N][N];
static int32_t b[N][N];
static int32_t c[N][N];
static int32_t eye[N][N];

static void matmul(int32_t (*x)[N], int32_t (*y)[N], int32_t (*z)[N]) {
  for (int i = 0; i < N; i++) {
    for (int j = 0; j < N; j++) {
      int32_t s = 0;
      for (int k = 0; k < N; k++) s += x[i][k] * y[k][j];
      z[i][j] = s;
    }
  }
}

int main(void) {
  for (int i = 0; i < N; i++) {
    for (int j = 0; j < N; j++) {
      a[i][j] = (i * 7 + j * 3) % 11 - 5;
      b[i][j] = (i * 5 + j * 9) % 13 - 6;
      eye[i][j] = (i == j);
    }
  }
  matmul(a, eye, c);
  for (int i = 0; i < N; i++)
    for (int j = 0; j < N; j++)
      if (c[i][j] != a[i][j]) return 1;
  matmul(a, b, c);
  int32_t total = 0;
  for (int i = 0; i < N; i++)
    for (int j = 0; j < N; j++) total += c[i][j];
  int32_t expect = 0;
  for (int k = 0; k < N; k++) {
    int32_t col = 0;
    int32_t row = 0;
    for (int i = 0; i < N; i++) col += a[i][k];
    for (int j = 0; j < N; j++) row += b[k][j];
    expect += col * row;
  }
  if (total != expect) return 2;
  return 0;
}

/* Benchmark: bench_requant.c built for plain RV32IMC, its kernel in C without the DSP
 * extension (the reference of make bench's ratio and checksum comparison). */
#define OD_BENCH_RV32
#include "bench_requant.c"

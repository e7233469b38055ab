/* A program with start-up code of its own that sets only the stack pointer: every other
 * integer and FP register keeps the value it had after reset, which the specification leaves
 * undefined (the testbench starts the design from a random state). The functions' prologues
 * save callee-saved registers that nothing has written, and their epilogues restore them;
 * the result is checked and reported through tohost. Linked without sw/crt0.S. */
#include <stdint.h>

volatile uint32_t tohost __attribute__((section(".tohost")));

__attribute__((naked, section(".text.init"))) void _start(void)
{
  __asm__ volatile(
      "la sp, __stack_top\n"
      "call entry\n"
      "1: j 1b\n");
}

/* Keeps many values live across calls, so GCC allocates s0..s11 and saves them. */
__attribute__((noinline)) static uint32_t mix(uint32_t a, uint32_t b)
{
  return (a * 2654435761u) ^ (b + 0x9e3779b9u);
}

__attribute__((noinline)) static uint32_t work(uint32_t n)
{
  uint32_t v[12];
  for (int i = 0; i < 12; i++) v[i] = mix(n, (uint32_t)i);
  uint32_t acc = 0;
  for (int i = 0; i < 12; i++) acc = mix(acc, v[i]) + v[(i + 5) % 12];
  return acc;
}

/* The same computation written without calls, for the check. */
static uint32_t reference(uint32_t n)
{
  uint32_t v[12];
  for (int i = 0; i < 12; i++) v[i] = (n * 2654435761u) ^ ((uint32_t)i + 0x9e3779b9u);
  uint32_t acc = 0;
  for (int i = 0; i < 12; i++) acc = ((acc * 2654435761u) ^ (v[i] + 0x9e3779b9u)) + v[(i + 5) % 12];
  return acc;
}

void entry(void)
{
  uint32_t code = 0;
  for (uint32_t n = 1; n < 8; n++) {
    if (work(n) != reference(n)) code = n;
  }
  tohost = (code << 1) | 1;
}

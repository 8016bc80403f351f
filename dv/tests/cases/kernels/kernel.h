#ifndef KERNEL_H
#define KERNEL_H

#include <stddef.h>
#include <stdint.h>

// region markers: slti x0, x0, id is a hint that writes nothing
#define MARK_WARMUP 1
#define MARK_MEASURE 2
#define MARK_END 3
#define MARK_STR(x) #x
#define MARK(id) __asm__ volatile("slti x0, x0, " MARK_STR(id) ::: "memory")

// 64-bit LCG, upper bits are the good ones
#define LCG_MUL 6364136223846793005ull
#define LCG_ADD 1442695040888963407ull

static inline uint64_t lcg_next(uint64_t *state)
{
  *state = *state * LCG_MUL + LCG_ADD;
  return *state;
}

// bijection on [0, 2^bits) so that node i lands in a scattered slot
static inline uint32_t scatter(uint32_t index, unsigned bits)
{
  uint32_t mask = (1u << bits) - 1u;
  uint32_t x = (index * 0x9e3779b1u) & mask;
  x ^= x >> (bits / 2u);
  x = (x * 0x85ebca6bu) & mask;
  x ^= x >> 7;
  return x;
}

// keep the compiler from folding results away
static inline void keep(uint64_t value)
{
  __asm__ volatile("" : : "r"(value) : "memory");
}

#endif

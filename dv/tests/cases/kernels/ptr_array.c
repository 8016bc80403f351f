#include "kernel.h"

#define ITEMS 10000
#define SLOT_BITS 16
#define WARMUP_PASSES 4
#define MEASURED_PASSES 5

struct item {
  int64_t key;
  int64_t weight;
  int64_t payload[6];
};

// 4 MB of 64-byte structs, reached only through the pointer array
static struct item pool[1 << SLOT_BITS];
static struct item *items[ITEMS];

__attribute__((noipa)) static int64_t total_weight(struct item *const *p, int count)
{
  int64_t sum = 0;
  for (int i = 0; i < count; i++)
    sum += p[i]->weight;
  return sum;
}

int main(void)
{
  for (uint32_t i = 0; i < ITEMS; i++) {
    struct item *it = &pool[scatter(i, SLOT_BITS)];
    it->weight = (int64_t)i;
    items[i] = it;
  }

  int64_t total = 0;
  MARK(MARK_WARMUP);
  for (int pass = 0; pass < WARMUP_PASSES; pass++)
    total += total_weight(items, ITEMS);

  MARK(MARK_MEASURE);
  for (int pass = 0; pass < MEASURED_PASSES; pass++)
    total += total_weight(items, ITEMS);

  MARK(MARK_END);
  keep((uint64_t)total);
  return 0;
}

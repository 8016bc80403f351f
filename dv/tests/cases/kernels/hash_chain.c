#include "kernel.h"

#define BUCKET_BITS 13
#define NODES 8000
#define SPREAD 16
#define QUERY_BITS 13
#define QUERIES (1 << QUERY_BITS)
#define KEY_MUL 0x9e3779b97f4a7c15ull
#define WARMUP_LOOKUPS 13500
#define MEASURED_LOOKUPS 14000

struct entry {
  uint64_t key;
  int64_t value;
  struct entry *next;
  int64_t spare;
};

// 8192 buckets at a load of 0.98, so about a third stay empty; entries
// sit SPREAD slots apart, one to a line over 4 MB
static struct entry *bucket[1 << BUCKET_BITS];
static struct entry pool[NODES * SPREAD];
static uint64_t query[QUERIES];

static inline uint32_t hash(uint64_t key)
{
  return (uint32_t)(key >> (64 - BUCKET_BITS));
}

__attribute__((noipa)) static int64_t lookups(const uint64_t *q, int first, int count)
{
  int64_t sum = 0;
  for (int i = first; i < first + count; i++) {
    uint64_t key = q[i & (QUERIES - 1)];
    for (const struct entry *e = bucket[hash(key)]; e; e = e->next) {
      if (e->key == key) {
        sum += e->value;
        break;
      }
    }
  }
  return sum;
}

int main(void)
{
  uint64_t seed = 0x5eed0005;

  for (uint32_t i = 0; i < NODES; i++) {
    struct entry *e = &pool[i * SPREAD];
    uint64_t key = (uint64_t)i * KEY_MUL;
    uint32_t h = hash(key);
    e->key = key;
    e->value = (int64_t)i;
    e->next = bucket[h];
    bucket[h] = e;
  }

  // keys 0..NODES-1 were inserted, so about one query in five misses
  for (int i = 0; i < QUERIES; i++)
    query[i] = ((lcg_next(&seed) >> 40) % (NODES + NODES / 4)) * KEY_MUL;

  MARK(MARK_WARMUP);
  int64_t total = lookups(query, 0, WARMUP_LOOKUPS);

  MARK(MARK_MEASURE);
  total += lookups(query, WARMUP_LOOKUPS, MEASURED_LOOKUPS);

  MARK(MARK_END);
  keep((uint64_t)total);
  return 0;
}

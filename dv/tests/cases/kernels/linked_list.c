#include "kernel.h"

#define NODES 10000
#define SLOT_BITS 16
#define PAYLOAD 6
#define WARMUP_STEPS 12500
#define MEASURED_STEPS 13000

struct node {
  int64_t value;
  struct node *next;
  int64_t payload[PAYLOAD];
};

// 4 MB of one-line slots, nodes scattered among them on a circular list
static struct node pool[1 << SLOT_BITS];

__attribute__((noipa)) static const struct node *walk(const struct node *p, int steps, int64_t *sum)
{
  int64_t total = 0;
  for (int n = 0; n < steps; n++) {
    total += p->value;
    total ^= p->payload[0] ^ p->payload[1] ^ p->payload[2];
    total ^= p->payload[3] ^ p->payload[4] ^ p->payload[5];
    p = p->next;
  }
  *sum += total;
  return p;
}

int main(void)
{
  uint64_t seed = 0x5eed0003;
  struct node *head = &pool[scatter(0, SLOT_BITS)];
  struct node *tail = head;

  head->value = (int64_t)(lcg_next(&seed) >> 32);
  for (uint32_t i = 1; i < NODES; i++) {
    struct node *n = &pool[scatter(i, SLOT_BITS)];
    n->value = (int64_t)(lcg_next(&seed) >> 32);
    tail->next = n;
    tail = n;
  }
  tail->next = head;

  int64_t total = 0;
  MARK(MARK_WARMUP);
  const struct node *p = walk(head, WARMUP_STEPS, &total);

  MARK(MARK_MEASURE);
  walk(p, MEASURED_STEPS, &total);

  MARK(MARK_END);
  keep((uint64_t)total);
  return 0;
}

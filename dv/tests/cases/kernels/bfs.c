#include "kernel.h"

#define VERTEX_BITS 12
#define VERTICES (1 << VERTEX_BITS)
#define SPREAD 16
#define MAX_DEGREE 15

struct vertex {
  int32_t degree;
  int32_t neighbor[MAX_DEGREE];
};

// vertex ids are multiples of SPREAD, so the 64-byte adjacency records
// span 4 MB and every visited flag sits in a line of its own
static struct vertex graph[VERTICES * SPREAD];
static int32_t visited[VERTICES * SPREAD];
static int32_t queue[VERTICES];

__attribute__((noipa)) static int bfs(int32_t source, int32_t stamp)
{
  int head = 0;
  int tail = 0;
  queue[tail++] = source;
  visited[source] = stamp;
  while (head < tail) {
    const struct vertex *v = &graph[queue[head++]];
    for (int k = 0; k < v->degree; k++) {
      int32_t u = v->neighbor[k];
      if (visited[u] != stamp) {
        visited[u] = stamp;
        queue[tail++] = u;
      }
    }
  }
  return tail;
}

int main(void)
{
  uint64_t seed = 0x5eed0002;

  // out-degree 3 to 6 towards uniformly drawn vertices
  for (uint32_t i = 0; i < VERTICES; i++) {
    struct vertex *v = &graph[i * SPREAD];
    uint64_t bits = lcg_next(&seed);
    int degree = 3 + (int)(bits >> 62);
    v->degree = degree;
    for (int k = 0; k < degree; k++) {
      bits <<= VERTEX_BITS;
      v->neighbor[k] = (int32_t)((bits >> (64 - VERTEX_BITS)) * SPREAD);
    }
  }

  MARK(MARK_WARMUP);
  int reached = bfs(0, 1);

  MARK(MARK_MEASURE);
  reached += bfs((VERTICES / 2) * SPREAD, 2);

  MARK(MARK_END);
  keep((uint64_t)reached);
  return reached > VERTICES ? 0 : 1;
}

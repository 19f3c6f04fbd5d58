/* Linked list build, walk, insert and delete */
#include <stdint.h>

struct node {
  struct node *next;
  uint32_t key;
  uint16_t weight;
  uint8_t tag;
};

#define NODES 96

static struct node pool[NODES];
static struct node *head;

static void insert_sorted(struct node *n)
{
  struct node **link = &head;
  while (*link && (*link)->key < n->key)
    link = &(*link)->next;
  n->next = *link;
  *link = n;
}

static void remove_odd(void)
{
  struct node **link = &head;
  while (*link) {
    if ((*link)->key & 1)
      *link = (*link)->next;
    else
      link = &(*link)->next;
  }
}

int main(void)
{
  uint32_t x = 2463534242u;
  for (int i = 0; i < NODES; i++) {
    x ^= x << 13;
    x ^= x >> 17;
    x ^= x << 5;
    pool[i].key = x % 1000;
    pool[i].weight = (uint16_t)i;
    pool[i].tag = (uint8_t)(x >> 24);
    insert_sorted(&pool[i]);
  }

  remove_odd();

  uint64_t sum = 0;
  int count = 0;
  for (struct node *n = head; n; n = n->next) {
    n->tag ^= 0x5a;
    n->weight += (uint16_t)count;
    sum = sum * 31 + n->key + n->weight + n->tag;
    count++;
  }
  return (int)(sum ^ count);
}

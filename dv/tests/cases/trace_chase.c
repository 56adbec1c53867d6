#include <stdint.h>

#define BUCKETS 32
#define NODES 128
#define LOOKUPS 192
#define PRUNE_EVERY 6

struct node {
  uint64_t key;
  struct node *next;
  uint32_t hash;
  uint16_t hits;
  uint8_t kind;
  int8_t bias;
  int16_t weight;
  uint16_t version;
  uint32_t owner;
};

// SHARED READ-ONLY TABLES
static const uint64_t multipliers[16] = {
    0xf2a74de452e6b439ull, 0x6513270e269e0d37ull, 0x0c5c7fd0a6a3a451ull, 0xd23f0824128b2f33ull,
    0x1818e811892f902bull, 0x9531985d5d9dc9f9ull, 0xe8e25d940ed90475ull, 0x36f675cc81e74ef5ull,
    0x1600a35a099950d9ull, 0x6b0d549b6f03675bull, 0x3d9c172411e20b8full, 0x8d116ece1738f7d9ull,
    0x0f21ddb66cad4a27ull, 0x90c192cfd3ac94afull, 0xf28c105d1fb17c23ull, 0xa170b33839263059ull};

static const int8_t biases[64] = {
    -97, 75,  -103, -15, -105, -60, 20,  86,  -55, -68, 29,  -36, -76, -32, 62,   -79,
    -96, -98, -23,  126, 90,   32,  110, 104, 57,  25,  -1,  -36, -4,  -87, 25,   125,
    47,  101, 19,   -91, -68,  86,  -44, 47,  -51, 122, 87,  -108, -89, 32, 46,   51,
    126, 105, -93,  -81, 10,   114, -95, -97, 30,  100, 17,  69,  49,  -117, 108, 53};

// PROGRAM DATA
static struct node pool[NODES];
static struct node *heads[BUCKETS];
static uint64_t keys[NODES];
static uint8_t pruned[NODES];
static uint32_t kind_count[8];
static uint64_t seed = 0x243f6a8885a308d3ull;
volatile uint64_t digest;

static uint64_t next_key(void) {
  seed ^= seed << 13;
  seed ^= seed >> 7;
  seed ^= seed << 17;
  return seed;
}

static uint32_t hash_of(uint64_t key) {
  return (uint32_t)((key * multipliers[key & 15]) >> 32);
}

static struct node *find(uint64_t key) {
  struct node *n = heads[hash_of(key) % BUCKETS];
  while (n != 0 && n->key != key) n = n->next;
  return n;
}

static void insert(int index) {
  uint64_t key = next_key();
  uint32_t hash = hash_of(key);
  struct node *n = &pool[index];

  keys[index] = key;
  n->key = key;
  n->hash = hash;
  n->hits = 0;
  n->kind = hash >> 29;
  n->bias = biases[hash & 63];
  n->weight = 0;
  n->version = 1;
  n->owner = index;
  n->next = heads[hash % BUCKETS];
  heads[hash % BUCKETS] = n;
  kind_count[n->kind]++;
}

static int prune(uint64_t key) {
  struct node **link = &heads[hash_of(key) % BUCKETS];
  while (*link != 0) {
    struct node *n = *link;
    if (n->key == key) {
      *link = n->next;
      n->next = 0;
      n->version++;
      kind_count[n->kind]--;
      return 1;
    }
    link = &n->next;
  }
  return 0;
}

int main(void) {
  uint32_t expected_hits = 0;
  uint32_t total_hits = 0;
  int64_t weights = 0;
  uint64_t kinds = 0;
  int misses = 0;
  int errors = 0;

  for (int i = 0; i < NODES; i++) insert(i);

  // One lookup in three is a key that was never inserted.
  for (int i = 0; i < LOOKUPS; i++) {
    uint64_t key = i % 3 == 2 ? next_key() : keys[(i * 7) % NODES];
    struct node *n = find(key);
    if (i % 3 != 2) expected_hits++;
    if (n == 0) {
      misses++;
      continue;
    }
    n->hits++;
    n->weight += n->bias;
    kinds += n->kind;
  }

  for (int i = 0; i < NODES; i += PRUNE_EVERY) {
    pruned[i] = 1;
    if (!prune(keys[i])) errors++;
  }

  // Every node is found again unless pruned, and its fields add up.
  for (int i = 0; i < NODES; i++) {
    struct node *n = find(keys[i]);
    if ((n == 0) != pruned[i]) errors++;
    if (n != 0) {
      if (n->owner != (uint32_t)i || n->weight != n->hits * n->bias) errors++;
      weights += n->weight;
    }
    total_hits += pool[i].hits;
  }
  if (total_hits != expected_hits || misses != LOOKUPS / 3) errors++;
  for (int k = 0; k < 8; k++) kinds += (uint64_t)kind_count[k] << (8 * k);

  digest = kinds ^ (uint64_t)weights ^ seed;
  return errors;
}

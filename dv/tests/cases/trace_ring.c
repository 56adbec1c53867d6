#include <stdint.h>

#define SLOTS 16
#define COMMANDS 64
#define POOL_BYTES 2048
#define MAX_PAYLOAD 200

enum { OP_COPY, OP_SUM };
enum { STATUS_POSTED = 1, STATUS_DONE, STATUS_BAD_SUM };

struct command {
  uint32_t source;
  uint32_t target;
  uint16_t length;
  uint8_t op;
  uint8_t status;
  uint32_t sum;
  uint64_t cookie;
  uint16_t id;
  uint16_t flags;
  uint32_t reserved[9];
};

_Static_assert(sizeof(struct command) == 64, "a command fills one line");

// SHARED READ-ONLY TABLES
static const uint16_t lengths[16] = {8, 13, 24, 40, 64, 3, 96, 120, 17, MAX_PAYLOAD, 48, 31, 72, 5,
                                     160, 56};
static const uint8_t bursts[8] = {1, 3, 2, 4, 1, 5, 2, 3};

// PROGRAM DATA
static struct command ring[SLOTS] __attribute__((aligned(64)));
static volatile uint32_t produced;
static volatile uint32_t consumed;
static uint8_t source[POOL_BYTES] __attribute__((aligned(64)));
static uint8_t target[POOL_BYTES] __attribute__((aligned(64)));
static uint32_t next_source = 0;
static uint32_t next_target = 7;
static uint64_t cookie = 0x6a09e667f3bcc909ull;

static uint32_t byte_sum(const uint8_t *bytes, uint32_t length) {
  uint32_t sum = 0;
  for (uint32_t i = 0; i < length; i++) sum = (sum << 1 | sum >> 31) + bytes[i];
  return sum;
}

// Byte steps up to an aligned target, then doublewords read at any source alignment.
static void copy_payload(uint8_t *to, const uint8_t *from, uint32_t length) {
  while (length > 0 && ((uintptr_t)to & 7) != 0) {
    *to++ = *from++;
    length--;
  }
  for (; length >= 8; length -= 8, to += 8, from += 8)
    *(uint64_t *)to = *(const uint64_t *)from;
  while (length-- > 0) *to++ = *from++;
}

static void produce(int count) {
  while (count-- > 0 && produced < COMMANDS && produced - consumed < SLOTS) {
    uint32_t id = produced;
    struct command *c = &ring[id % SLOTS];
    uint16_t length = lengths[(id * 5 + 3) % 16];

    c->source = next_source;
    c->target = next_target;
    c->length = length;
    c->op = id % 2 ? OP_SUM : OP_COPY;
    c->sum = c->op == OP_SUM ? byte_sum(source + next_source, length) : 0;
    c->cookie = cookie;
    c->id = id;
    c->flags = length > 64 ? 0x8000 | id : id;
    c->status = STATUS_POSTED;

    // Odd strides leave both ends of a payload at every alignment.
    next_source = (next_source + length * 3 + 5) % (POOL_BYTES - MAX_PAYLOAD);
    next_target = (next_target + length + 11) % (POOL_BYTES - MAX_PAYLOAD);
    cookie = cookie * 0x5851f42d4c957f2dull + 1;
    produced = id + 1;
  }
}

static void consume(int count) {
  while (count-- > 0 && consumed != produced) {
    uint32_t id = consumed;
    struct command *c = &ring[id % SLOTS];

    copy_payload(target + c->target, source + c->source, c->length);
    if (c->op == OP_SUM && byte_sum(target + c->target, c->length) != c->sum)
      c->status = STATUS_BAD_SUM;
    else
      c->status = STATUS_DONE;
    c->reserved[id % 9] = (uint32_t)c->cookie;
    consumed = id + 1;
  }
}

int main(void) {
  uint64_t *words = (uint64_t *)source;
  int errors = 0;

  for (int i = 0; i < POOL_BYTES / 8; i++) words[i] = 0x0101010101010101ull * (i & 0xff) ^ cookie;

  for (int round = 0; consumed < COMMANDS; round++) {
    produce(bursts[round % 8]);
    consume(bursts[(round + 3) % 8]);
  }

  for (int slot = 0; slot < SLOTS; slot++)
    if (ring[slot].status != STATUS_DONE) errors++;
  return errors;
}

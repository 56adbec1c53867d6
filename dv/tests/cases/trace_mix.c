#include <stdint.h>

#define PAGE 4096
#define LINE 64
#define ROUNDS 400

// SHARED READ-ONLY TABLES
static const int16_t halves[32] = {
    -32768, 32767, -1,    1,     -129,  128,   -256, 255,   0x7f00, -0x7f00, 12345,
    -12345, 0x1234, -0x1234, 42, -42, 0x0100, -0x0100, 0x4000, -0x4000, 7,   -7,
    0x00ff, -0x00ff, 0x5a5a, -0x5a5a, 1000,  -1000, 0x7ffe, -0x7ffe, 3,    -3};
static const int8_t bytes[16] = {-128, 127, -1, 1, -64, 64, -2, 2, 0x55, -0x55, 17, -17, 0, 99, -99, 33};

// PROGRAM DATA
static uint8_t area[3 * PAGE] __attribute__((aligned(PAGE)));
static uint64_t state = 0x9e3779b97f4a7c15ull;

static uint64_t next(void) {
  state ^= state << 13;
  state ^= state >> 7;
  state ^= state << 17;
  return state;
}

static void store(volatile uint8_t *at, int size, uint64_t value) {
  switch (size) {
    case 0: *at = value; break;
    case 1: *(volatile uint16_t *)at = value; break;
    case 2: *(volatile uint32_t *)at = value; break;
    default: *(volatile uint64_t *)at = value; break;
  }
}

static uint64_t load(volatile uint8_t *at, int size, int sign) {
  switch (size) {
    case 0: return sign ? (uint64_t)*(volatile int8_t *)at : *at;
    case 1: return sign ? (uint64_t)*(volatile int16_t *)at : *(volatile uint16_t *)at;
    case 2: return sign ? (uint64_t)*(volatile int32_t *)at : *(volatile uint32_t *)at;
    default: return *(volatile uint64_t *)at;
  }
}

// The value an access of the given size reads, assembled from byte loads.
static uint64_t assemble(volatile uint8_t *at, int size, int sign) {
  int width = 8 << size;
  uint64_t value = 0;
  for (int i = 0; i < 1 << size; i++) value |= (uint64_t)at[i] << (8 * i);
  if (sign && width < 64 && (value >> (width - 1) & 1)) value |= ~0ull << width;
  return value;
}

// Aligned, inside a line, across a line, or across a page into the next one.
static uint32_t place(uint64_t r, int size) {
  int bytes_wide = 1 << size;
  uint32_t spill = bytes_wide > 1 ? 1 + (r >> 20) % (bytes_wide - 1) : 0;
  switch ((r >> 2) & 3) {
    case 0: return (r >> 8) & (PAGE - 1) & ~(uint32_t)(bytes_wide - 1);
    case 1: return ((r >> 8) & (PAGE - LINE)) + 8 + spill;
    case 2: return ((r >> 8) & (PAGE - LINE)) + LINE - spill;
    default: return PAGE - spill;
  }
}

int main(void) {
  int64_t table_sum = 0;
  int errors = 0;

  for (int round = 0; round < ROUNDS; round++) {
    uint64_t r = next();
    int size = r & 3;
    int sign = (r >> 30) & 1;
    volatile uint8_t *at = area + ((r >> 4) & 1) * PAGE + place(r, size);
    uint64_t value = next();

    store(at, size, value);
    if (load(at, size, sign) != assemble(at, size, sign)) errors++;

    // A narrower signed read from inside the value just written.
    if (size > 0) {
      int inner = (r >> 33) % (1 << size);
      if ((uint64_t)(int64_t)(int8_t)(value >> (8 * inner)) != load(at + inner, 0, 1)) errors++;
    }

    table_sum += halves[(r >> 40) & 31] + bytes[(r >> 45) & 15];
    table_sum += *(const volatile uint16_t *)&halves[(r >> 50) & 31];
  }

  *(volatile int64_t *)(area + 2 * PAGE) = table_sum;
  return errors;
}

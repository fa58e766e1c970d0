#include <stdint.h>

#define KERNEL_DATA __attribute__((section(".kdata"), aligned(64)))
#define TIMED_START() __asm__ volatile("slti x0, x0, 1" ::: "memory")
#define TIMED_END() __asm__ volatile("slti x0, x0, 2" ::: "memory")

#define LCG_MULTIPLIER 6364136223846793005ull
#define LCG_INCREMENT 1442695040888963407ull
#define GOLDEN 0x9e3779b97f4a7c15ull

#ifndef STRUCT_BYTES
#error "build with -DSTRUCT_BYTES=N"
#endif

#define COVER_BYTES (3u << 19)
#define MAX_ELEMENTS 24576
#define ELEMENTS (COVER_BYTES / STRUCT_BYTES < MAX_ELEMENTS ? COVER_BYTES / STRUCT_BYTES : MAX_ELEMENTS)

struct record {
    uint64_t field[STRUCT_BYTES / 8];
};

_Static_assert(sizeof(struct record) == STRUCT_BYTES, "STRUCT_BYTES must be a multiple of 8 and at least 16");

static struct record records[ELEMENTS] KERNEL_DATA;
volatile uint64_t sink;

int main(void)
{
    uint64_t seed = 1;

    // FILL
    for (unsigned i = 0; i < ELEMENTS; i++) {
        for (unsigned j = 0; j < STRUCT_BYTES / 8; j++) {
            seed = seed * LCG_MULTIPLIER + LCG_INCREMENT;
            records[i].field[j] = seed >> 16;
        }
    }

    // STRIDE OVER FIELD 1
    TIMED_START();
    uint64_t sum = 0;
    for (unsigned i = 0; i < ELEMENTS; i++) {
        uint64_t value = records[i].field[1];
        value = (value ^ (value >> 29)) * GOLDEN;
        sum += value ^ (value >> 32);
    }
    sink = sum;
    TIMED_END();

    return 0;
}

#include <stdint.h>

#define KERNEL_DATA __attribute__((section(".kdata"), aligned(64)))
#define TIMED_START() __asm__ volatile("slti x0, x0, 1" ::: "memory")
#define TIMED_END() __asm__ volatile("slti x0, x0, 2" ::: "memory")

#define LCG_MULTIPLIER 6364136223846793005ull
#define LCG_INCREMENT 1442695040888963407ull
#define GOLDEN 0x9e3779b97f4a7c15ull

#define ELEMENTS 65536

static uint64_t array[ELEMENTS] KERNEL_DATA;
volatile uint64_t sink;

int main(void)
{
    uint64_t seed = 1;

    // FILL
    for (int i = 0; i < ELEMENTS; i++) {
        seed = seed * LCG_MULTIPLIER + LCG_INCREMENT;
        array[i] = seed >> 16;
    }

    // SWEEP
    TIMED_START();
    uint64_t sum = 0;
    for (int i = 0; i < ELEMENTS; i++) {
        uint64_t value = array[i];
        sum += (value ^ (value >> 7)) * GOLDEN;
    }
    sink = sum;
    TIMED_END();

    return 0;
}

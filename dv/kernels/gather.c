#include <stdint.h>

#define KERNEL_DATA __attribute__((section(".kdata"), aligned(64)))
#define TIMED_START() __asm__ volatile("slti x0, x0, 1" ::: "memory")
#define TIMED_END() __asm__ volatile("slti x0, x0, 2" ::: "memory")

#define LCG_MULTIPLIER 6364136223846793005ull
#define LCG_INCREMENT 1442695040888963407ull
#define GOLDEN 0x9e3779b97f4a7c15ull

#define ARRAY_WORDS (1u << 17)
#define ITERATIONS 32768

static uint64_t array[ARRAY_WORDS] KERNEL_DATA;
static uint32_t indices[ITERATIONS] KERNEL_DATA;
volatile uint64_t sink;

int main(void)
{
    uint64_t seed = 1;

    // FILL
    for (uint32_t i = 0; i < ARRAY_WORDS; i++) {
        seed = seed * LCG_MULTIPLIER + LCG_INCREMENT;
        array[i] = seed >> 16;
    }
    for (uint32_t i = 0; i < ITERATIONS; i++) {
        seed = seed * LCG_MULTIPLIER + LCG_INCREMENT;
        indices[i] = (uint32_t)(seed >> 33) & (ARRAY_WORDS - 1);
    }

    // GATHER
    TIMED_START();
    uint64_t sum = 0;
    for (uint32_t i = 0; i < ITERATIONS; i++) {
        uint64_t value = array[indices[i]];
        value = (value ^ (value >> 29)) * GOLDEN;
        sum += value ^ (value >> 32);
    }
    sink = sum;
    TIMED_END();

    return 0;
}

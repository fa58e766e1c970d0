#include <stdint.h>

#define KERNEL_DATA __attribute__((section(".kdata"), aligned(64)))
#define TIMED_START() __asm__ volatile("slti x0, x0, 1" ::: "memory")
#define TIMED_END() __asm__ volatile("slti x0, x0, 2" ::: "memory")

#define LCG_MULTIPLIER 6364136223846793005ull
#define LCG_INCREMENT 1442695040888963407ull
#define GOLDEN 0x9e3779b97f4a7c15ull

#define TABLE_BYTES (1u << 20)
#define SLOT_BITS 16
#define SLOTS (1u << SLOT_BITS)
#define KEYS (SLOTS / 2)
#define PROBES 32768
#define MISS_BIT (1ull << 63)

struct entry {
    uint64_t key; // 0 marks an empty slot
    uint64_t value;
};

_Static_assert(sizeof(struct entry) * SLOTS == TABLE_BYTES, "table size");

static struct entry table[SLOTS] KERNEL_DATA;
volatile uint64_t sink;

static inline uint32_t home_slot(uint64_t key)
{
    return (uint32_t)((key * GOLDEN) >> (64 - SLOT_BITS));
}

static inline uint64_t next_key(uint64_t *seed)
{
    *seed = *seed * LCG_MULTIPLIER + LCG_INCREMENT;
    return (*seed >> 1) | 1;
}

int main(void)
{
    uint64_t seed;

    // CLEAR
    for (uint32_t s = 0; s < SLOTS; s++) {
        table[s].key = 0;
        table[s].value = 0;
    }

    // INSERT
    seed = 1;
    for (uint32_t i = 0; i < KEYS; i++) {
        uint64_t key = next_key(&seed);
        uint32_t s = home_slot(key);
        while (table[s].key != 0)
            s = (s + 1) & (SLOTS - 1);
        table[s].key = key;
        table[s].value = i;
    }

    // PROBE
    // Keys replay the insert sequence, and every odd probe sets the top bit,
    // which no stored key has, so half the probes hit and half miss.
    TIMED_START();
    seed = 1;
    uint64_t sum = 0;
    uint64_t misses = 0;
    for (uint32_t i = 0; i < PROBES; i++) {
        uint64_t key = next_key(&seed);
        if (i & 1)
            key |= MISS_BIT;
        uint32_t s = home_slot(key);
        for (;;) {
            uint64_t stored = table[s].key;
            if (stored == key) {
                sum += table[s].value;
                break;
            }
            if (stored == 0) {
                misses++;
                break;
            }
            s = (s + 1) & (SLOTS - 1);
        }
    }
    sink = sum + misses;
    TIMED_END();

    return 0;
}

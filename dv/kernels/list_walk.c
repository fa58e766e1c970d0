#include <stdint.h>

#define KERNEL_DATA __attribute__((section(".kdata"), aligned(64)))
#define TIMED_START() __asm__ volatile("slti x0, x0, 1" ::: "memory")
#define TIMED_END() __asm__ volatile("slti x0, x0, 2" ::: "memory")

#define LCG_MULTIPLIER 6364136223846793005ull
#define LCG_INCREMENT 1442695040888963407ull
#define GOLDEN 0x9e3779b97f4a7c15ull

#ifndef NODES
#error "build with -DNODES=N"
#endif

#define PASSES 2

struct node {
    struct node *next;
    uint64_t payload[7];
};

_Static_assert(sizeof(struct node) == 64, "one node per line");

// NODE PLACEMENT
#ifdef SET_CONFLICT
// Nodes are placed 128 KiB apart, so 32 of them share each set of a 2 MiB,
// 16-way L2 with 64-byte lines. With 32 lines cycling through 16 ways, LRU
// keeps none of them from one pass to the next.
#define SET_SPAN_NODES (128 * 1024 / 64)
#define NODES_PER_SET 32
#define POOL_NODES (SET_SPAN_NODES * NODES_PER_SET)
#define SLOT(k) (((k) % NODES_PER_SET) * SET_SPAN_NODES + (k) / NODES_PER_SET)
_Static_assert(NODES <= POOL_NODES, "pool too small");
#else
#define POOL_NODES NODES
#define SLOT(k) (k)
#endif

static struct node pool[POOL_NODES] KERNEL_DATA;
static uint32_t order[NODES];
volatile uint64_t sink;

int main(void)
{
    uint64_t seed = 1;

    // SHUFFLE
    for (uint32_t i = 0; i < NODES; i++)
        order[i] = i;
    for (uint32_t i = NODES - 1; i > 0; i--) {
        seed = seed * LCG_MULTIPLIER + LCG_INCREMENT;
        uint32_t j = (uint32_t)((seed >> 33) % (i + 1));
        uint32_t swap = order[i];
        order[i] = order[j];
        order[j] = swap;
    }

    // LINK
    for (uint32_t i = 0; i < NODES; i++) {
        struct node *current = &pool[SLOT(order[i])];
        current->next = i + 1 < NODES ? &pool[SLOT(order[i + 1])] : 0;
        current->payload[0] = i;
    }
    struct node *head = &pool[SLOT(order[0])];

    // WALK
    TIMED_START();
    uint64_t hash = 0;
    uint64_t checksum = 0;
    uint64_t visits = 0;
    for (int pass = 0; pass < PASSES; pass++) {
        for (struct node *current = head; current; current = current->next) {
            uint64_t address = (uintptr_t)current;
            hash = (hash ^ (address >> 6)) * GOLDEN;
            hash ^= hash >> 31;
            checksum += (address & 0xfc0) ^ visits;
            visits++;
        }
    }
    sink = hash + checksum + visits;
    TIMED_END();

    return 0;
}

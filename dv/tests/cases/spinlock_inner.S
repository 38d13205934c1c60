// The case is the divergence inside the retry loop, which a lower yield limit keeps.
#define SPIN_VARIANT 2
#define SPIN_YIELD_LIMIT 8
#include "spinlock.S"

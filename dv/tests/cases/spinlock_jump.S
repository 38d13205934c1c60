// The case is the backward jump closing the retry loop, which a lower yield limit keeps.
#define SPIN_VARIANT 1
#define SPIN_YIELD_LIMIT 8
#include "spinlock.S"

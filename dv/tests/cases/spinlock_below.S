// The case is the holder yielding inside its loop, so a lower yield limit and a shorter loop
// keep it at a quarter of the spinning.
#define SPIN_VARIANT 3
#define SPIN_YIELD_LIMIT 8
#define SPIN_CRITICAL_LOOP 24
#include "spinlock.S"

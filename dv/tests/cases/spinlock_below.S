#define SPIN_VARIANT 3
#include "spinlock.S"

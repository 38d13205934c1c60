#define SPIN_VARIANT 2
#include "spinlock.S"

#define SPIN_VARIANT 1
#include "spinlock.S"

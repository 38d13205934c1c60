#define SLOW_LR
#include "atomic_slow_line.S"

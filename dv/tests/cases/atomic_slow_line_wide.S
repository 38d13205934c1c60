#define SLOW_WARPS 32
#define SLOW_LINE 21
#include "atomic_slow_line.S"

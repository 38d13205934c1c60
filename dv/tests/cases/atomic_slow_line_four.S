#define SLOW_WARPS 5
#define SLOW_LINE 3
#include "atomic_slow_line.S"

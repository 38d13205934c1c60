#define SLOW_LINE_PER_WARP
#include "atomic_slow_line.S"

#define SLOW_AND
#include "atomic_slow_line.S"

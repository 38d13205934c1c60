#define THREADS 512
#include "atomic_after_miss.S"

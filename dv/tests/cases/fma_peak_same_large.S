#define FMA_THREADS 1024
#define FMA_SAME_SOURCE
#include "fma_peak.S"

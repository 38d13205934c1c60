#define FMA_THREADS 1024
#include "fma_peak.S"

#define MMA_THREADS 1024
#include "mma_peak.S"

#define FMA_THREADS 1024
#include "packed_peak.S"

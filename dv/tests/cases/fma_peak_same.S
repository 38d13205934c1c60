#define FMA_SAME_SOURCE
#include "fma_peak.S"

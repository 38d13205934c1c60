#define MIX_THREADS 1024
#include "mix_all.S"

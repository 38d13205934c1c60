#define WARPS 8
#include "store_burst.S"

#define WARPS 16
#include "store_burst.S"

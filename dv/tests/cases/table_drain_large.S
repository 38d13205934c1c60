#define WARPS 32
#define SPAN 1
#define LOCAL_SHIFT 1
#include "table_drain.S"

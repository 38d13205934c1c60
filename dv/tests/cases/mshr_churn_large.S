#define WARPS 32
#define SHARE 2
#include "mshr_churn.S"

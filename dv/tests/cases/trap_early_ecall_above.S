#define ECALL_WARP 3
#include "trap_early_ecall.S"

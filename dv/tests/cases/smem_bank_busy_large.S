#define BANK_WARPS 14
#include "smem_bank_busy.S"

#define GEMM_COL_SHIFT 2
#define GEMM_ROW_BLOCKS 2
#include "mma_gemm.S"

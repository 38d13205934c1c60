#define PARTIAL_CTAS 16
#include "alu_partial.S"

#define STORE_FIRST
#include "store_misaligned_behind.S"

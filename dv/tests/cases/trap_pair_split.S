#define SPLIT
#include "trap_pair.S"

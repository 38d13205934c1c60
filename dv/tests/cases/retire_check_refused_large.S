#define REFUSED
#define CTAS 64
#include "retire_check.S"

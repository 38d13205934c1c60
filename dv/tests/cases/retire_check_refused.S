#define REFUSED
#include "retire_check.S"

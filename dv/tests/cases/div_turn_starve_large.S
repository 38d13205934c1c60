#define DIV_STARVE_THREADS 1024
#define DIV_STARVE_PART_SHIFT 1
#include "div_turn_starve.S"

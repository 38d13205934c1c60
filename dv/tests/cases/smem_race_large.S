#define RACE_LARGE
#include "smem_race.S"

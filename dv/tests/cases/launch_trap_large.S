#define THREADS 1024
#include "launch_trap.S"

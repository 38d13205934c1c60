#define DIV_LOCK_SHARED
#define DIV_LOCK_THREADS 1024
#include "div_turn_lock.S"

#define DIV_LOCK_SHARED
#include "div_turn_lock.S"

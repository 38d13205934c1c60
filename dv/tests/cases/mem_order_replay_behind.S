#define BEHIND
#include "mem_order_replay.S"

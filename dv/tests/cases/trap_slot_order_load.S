#define LOAD_PAIR
#include "trap_slot_order.S"

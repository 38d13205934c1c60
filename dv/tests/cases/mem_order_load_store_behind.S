#define BEHIND
#include "mem_order_load_store.S"

#define BEHIND
#include "mem_order_store_mshr.S"

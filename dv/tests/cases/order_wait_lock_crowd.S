#define ORDER_WAIT_WARPS 8
#define ORDER_WAIT_RELEASER 7
#define ORDER_WAIT_SPIN_REFUSED 1
#include "order_wait_lock.S"

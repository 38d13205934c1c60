#define ORDER_WAIT_WARPS 16
#define ORDER_WAIT_RELEASER 15
#define ORDER_WAIT_SPIN_REFUSED 1
#include "order_wait_lock.S"

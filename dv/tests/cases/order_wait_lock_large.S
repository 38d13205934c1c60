#define ORDER_WAIT_RELEASER 1
#include "order_wait_lock.S"

#define ORDER_WAIT_WARPS 8
#define ORDER_WAIT_RELEASER 7
#define ORDER_WAIT_RUN 2
#include "order_wait_lock.S"

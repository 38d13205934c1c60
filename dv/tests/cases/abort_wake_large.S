#define WAKE_WARPS 16
#define WAKE_STORE_DELAY 16
// The shared-line store of the even CTA is accepted at its first pass on this build, so no
// replay of it is refused for order.
#define WAKE_SHARED_ACCEPTED
#include "abort_wake.S"

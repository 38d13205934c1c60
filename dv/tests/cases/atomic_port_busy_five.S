#define PORT_WARPS 5
#include "atomic_port_busy.S"

#define COPY_CTAS 4
#define COPY_BYTES (86 * 24 * 128)
#include "copy_pipelined.S"

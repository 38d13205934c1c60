#define COPY_CTAS 4
#include "copy_pipelined.S"

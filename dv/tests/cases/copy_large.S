#define COPY_CTAS 4
#define COPY_BYTES 262144
#include "copy.S"

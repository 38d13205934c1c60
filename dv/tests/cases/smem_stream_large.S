#define STREAM_THREADS 1024
#include "smem_stream.S"

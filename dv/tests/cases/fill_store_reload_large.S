#define THREADS 512
#include "fill_store_reload.S"

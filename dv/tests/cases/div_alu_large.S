#define DIV_THREADS 1024
#include "div_alu.S"

#define DIV_NONE
#include "div_alu.S"

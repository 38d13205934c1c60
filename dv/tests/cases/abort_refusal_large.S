#define LOOP 19
#define PAD 2
#include "abort_refusal.S"

// Copy with six registers, one for each entry of the warp's scoreboard, and chunks of 24 lines.
// One CTA moves 342 chunks (1,050,624 bytes) unless the including kernel sets the size.
#define COPY_DEPTH 6
#define CHUNK_LINES 24
#ifndef COPY_BYTES
#define COPY_BYTES (342 * 24 * 128)
#endif
#include "copy.S"

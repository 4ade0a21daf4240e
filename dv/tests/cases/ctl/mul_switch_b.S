// =============================================================================
// mul_switch_b.S : the yield program with other operand values
// =============================================================================

#define FIRST_VALUE  -0x2468ace
#define SECOND_VALUE 0x5bd1
#include "mul_switch_a.S"

/* Bytecode interpreter that dispatches through a jump table of twelve targets */

#include "prog.h"

#define RUNS PICK(300, 30)

enum {
  OP_PUSH, OP_DUP, OP_ADD, OP_SUB, OP_MUL, OP_XOR, OP_SHL, OP_SWAP, OP_DEC, OP_ACC, OP_JNZ, OP_HALT
};

/* Add 2((n << 3) ^ 5) - 1 for n from 10 down to 1, through every opcode */
static const uint8_t loop_code[] = {
  OP_PUSH, 10,
  OP_DUP, OP_PUSH, 3, OP_SHL, OP_PUSH, 1, OP_MUL, OP_PUSH, 5, OP_XOR,
  OP_DUP, OP_ADD, OP_PUSH, 1, OP_SUB, OP_SWAP, OP_SWAP, OP_ACC,
  OP_DEC, OP_JNZ, 2,
  OP_HALT,
};

static uint8_t random_code[128];

/* Run a program and return its accumulator plus the top of its stack */
static NOIPA int64_t run(const uint8_t *code)
{
  int64_t stack[16];
  int64_t acc = 0;
  int sp = 0;
  int pc = 0;
  for (;;) {
    switch (code[pc++]) {
    case OP_PUSH: stack[sp++] = code[pc++]; break;
    case OP_DUP: stack[sp] = stack[sp - 1]; sp++; break;
    case OP_ADD: sp--; stack[sp - 1] += stack[sp]; break;
    case OP_SUB: sp--; stack[sp - 1] -= stack[sp]; break;
    case OP_MUL: sp--; stack[sp - 1] *= stack[sp]; break;
    case OP_XOR: sp--; stack[sp - 1] ^= stack[sp]; break;
    case OP_SHL: sp--; stack[sp - 1] <<= stack[sp] & 7; break;
    case OP_SWAP: {
      int64_t top = stack[sp - 1];
      stack[sp - 1] = stack[sp - 2];
      stack[sp - 2] = top;
      break;
    }
    case OP_DEC: stack[sp - 1]--; break;
    case OP_ACC: acc += stack[--sp]; break;
    case OP_JNZ: {
      int target = code[pc++];
      if (stack[sp - 1] != 0)
        pc = target;
      break;
    }
    default: return acc + (sp > 0 ? stack[sp - 1] : 0);
    }
  }
}

/* Fill a straight-line program of random operations that keeps one to thirteen values */
static void make_random(uint32_t *state)
{
  int length = 0;
  int depth = 1;
  random_code[length++] = OP_PUSH;
  random_code[length++] = 1;
  while (length + 3 < ARRAY_SIZE(random_code)) {
    uint32_t op = next_random(state) % 10;
    if ((op == OP_PUSH || op == OP_DUP) && depth >= 13)
      op = OP_ADD;
    if (op >= OP_ADD && op != OP_DEC && depth < 2)
      op = OP_DUP;
    random_code[length++] = (uint8_t)op;
    if (op == OP_PUSH)
      random_code[length++] = (uint8_t)(next_random(state) & 15);
    if (op == OP_PUSH || op == OP_DUP)
      depth++;
    else if (op != OP_SWAP && op != OP_DEC)
      depth--;
  }
  random_code[length] = OP_HALT;
}

int main(void)
{
  uint32_t state = 88172645u;
  int errors = 0;

  make_random(&state);
  int64_t first = run(loop_code);
  int64_t mixed = run(random_code);
  for (int i = 0; i < RUNS; i++) {
    if (run(loop_code) != first)
      errors++;
    if (i % 8 == 0 && run(random_code) != mixed)
      errors++;
  }

  /* Sum of 2((n << 3) ^ 5) - 1 for n = 1 to 10 */
  int64_t expected = 0;
  for (int64_t n = 1; n <= 10; n++)
    expected += 2 * ((n << 3) ^ 5) - 1;
  return errors != 0 || first != expected;
}

/* Bytecode interpreter */

#include "prog.h"

enum opcode {
  OP_HALT,
  OP_PUSH,
  OP_LOAD,
  OP_STORE,
  OP_ADD,
  OP_SUB,
  OP_MUL,
  OP_AND,
  OP_XOR,
  OP_SHR,
  OP_DUP,
  OP_LT,
  OP_EQ,
  OP_JZ,
  OP_JNZ,
  OP_JMP,
  OP_DEC
};

#define REGISTER_COUNT 8
#define STACK_DEPTH 16

/* Mix a counter into an accumulator, with an extra step every fourth pass */
static const int32_t mix_program[] = {
  /* 0: loop */
  OP_LOAD, 0, OP_PUSH, 3, OP_AND, OP_JNZ, 14,
  OP_LOAD, 1, OP_LOAD, 0, OP_XOR, OP_STORE, 1,
  /* 14: skip */
  OP_LOAD, 1, OP_PUSH, 31, OP_MUL,
  OP_LOAD, 0, OP_DUP, OP_PUSH, 3, OP_SHR, OP_XOR, OP_ADD,
  OP_PUSH, 0xffffff, OP_AND, OP_STORE, 1,
  OP_DEC, 0, OP_LOAD, 0, OP_JNZ, 0,
  OP_HALT
};

/* Greatest common divisor by repeated subtraction */
static const int32_t gcd_program[] = {
  /* 0: loop */
  OP_LOAD, 0, OP_LOAD, 1, OP_EQ, OP_JNZ, 32,
  OP_LOAD, 0, OP_LOAD, 1, OP_LT, OP_JZ, 23,
  OP_LOAD, 1, OP_LOAD, 0, OP_SUB, OP_STORE, 1, OP_JMP, 0,
  /* 23: a greater than b */
  OP_LOAD, 0, OP_LOAD, 1, OP_SUB, OP_STORE, 0, OP_JMP, 0,
  /* 32: done */
  OP_HALT
};

/* Run a bytecode program on the given registers */
static NOINLINE void run(const int32_t *code, int64_t *regs)
{
  int64_t stack[STACK_DEPTH];
  int sp = 0;
  int pc = 0;

  for (;;) {
    int32_t op = code[pc++];
    int64_t a;
    int64_t b;

    switch (op) {
      case OP_HALT:
        return;
      case OP_PUSH:
        stack[sp++] = code[pc++];
        break;
      case OP_LOAD:
        stack[sp++] = regs[code[pc++]];
        break;
      case OP_STORE:
        regs[code[pc++]] = stack[--sp];
        break;
      case OP_ADD:
        b = stack[--sp];
        stack[sp - 1] += b;
        break;
      case OP_SUB:
        b = stack[--sp];
        stack[sp - 1] -= b;
        break;
      case OP_MUL:
        b = stack[--sp];
        stack[sp - 1] *= b;
        break;
      case OP_AND:
        b = stack[--sp];
        stack[sp - 1] &= b;
        break;
      case OP_XOR:
        b = stack[--sp];
        stack[sp - 1] ^= b;
        break;
      case OP_SHR:
        b = stack[--sp];
        stack[sp - 1] = (uint64_t)stack[sp - 1] >> b;
        break;
      case OP_DUP:
        a = stack[sp - 1];
        stack[sp++] = a;
        break;
      case OP_LT:
        b = stack[--sp];
        stack[sp - 1] = stack[sp - 1] < b;
        break;
      case OP_EQ:
        b = stack[--sp];
        stack[sp - 1] = stack[sp - 1] == b;
        break;
      case OP_JZ:
        a = stack[--sp];
        pc = a == 0 ? code[pc] : pc + 1;
        break;
      case OP_JNZ:
        a = stack[--sp];
        pc = a != 0 ? code[pc] : pc + 1;
        break;
      case OP_JMP:
        pc = code[pc];
        break;
      case OP_DEC:
        regs[code[pc]]--;
        pc++;
        break;
      default:
        regs[REGISTER_COUNT - 1] = -1;
        return;
    }
  }
}

/* Compute the mix program natively */
static NOINLINE int64_t mix_reference(int64_t count, int64_t acc)
{
  for (int64_t i = count; i != 0; i--) {
    if ((i & 3) == 0)
      acc ^= i;
    acc = (acc * 31 + (i ^ (i >> 3))) & 0xffffff;
  }
  return acc;
}

/* Compute a greatest common divisor natively */
static NOINLINE int64_t gcd_reference(int64_t a, int64_t b)
{
  while (b != 0) {
    int64_t t = a % b;
    a = b;
    b = t;
  }
  return a;
}

int main(void)
{
  uint32_t seed = 0x2545f491u;
  int errors = 0;

  /* Run the mix program with varying counts */
  for (int rep = 0; rep < PICK(6, 3); rep++) {
    int64_t regs[REGISTER_COUNT] = {0};
    int64_t count = PICK(40 + (next_random(&seed) & 63), 8 + (next_random(&seed) & 7));
    regs[0] = count;
    regs[1] = rep + 1;
    run(mix_program, regs);
    if (regs[1] != mix_reference(count, rep + 1) || regs[REGISTER_COUNT - 1] != 0)
      errors++;
  }

  /* Run the gcd program on random pairs */
  for (int rep = 0; rep < PICK(40, 4); rep++) {
    int64_t regs[REGISTER_COUNT] = {0};
    int64_t common = 1 + (next_random(&seed) & 7);
    int64_t a = common * (1 + (next_random(&seed) & 31));
    int64_t b = common * (1 + (next_random(&seed) & 31));
    regs[0] = a;
    regs[1] = b;
    run(gcd_program, regs);
    if (regs[0] != gcd_reference(a, b) || regs[REGISTER_COUNT - 1] != 0)
      errors++;
  }

  return errors != 0;
}

#include "runtime.h"
#include "bytecode.h"

#define STACK_DEPTH 16

static int64_t run(const struct bytecode *code)
{
  int64_t stack[STACK_DEPTH];
  int64_t vars[VAR_COUNT] = {0};
  int sp = 0;
  int pc = 0;

  for (;;) {
    const struct bytecode *insn = &code[pc++];
    int64_t top;

    switch (insn->op) {
    case OP_PUSH:
      stack[sp++] = insn->arg;
      break;
    case OP_LOAD:
      stack[sp++] = vars[insn->arg];
      break;
    case OP_STORE:
      vars[insn->arg] = stack[--sp];
      break;
    case OP_ADD:
      top = stack[--sp];
      stack[sp - 1] += top;
      break;
    case OP_SUB:
      top = stack[--sp];
      stack[sp - 1] -= top;
      break;
    case OP_MUL:
      top = stack[--sp];
      stack[sp - 1] *= top;
      break;
    case OP_XOR:
      top = stack[--sp];
      stack[sp - 1] ^= top;
      break;
    case OP_AND:
      top = stack[--sp];
      stack[sp - 1] &= top;
      break;
    case OP_SHR:
      stack[sp - 1] >>= insn->arg;
      break;
    case OP_DUP:
      stack[sp] = stack[sp - 1];
      sp++;
      break;
    case OP_LT:
      top = stack[--sp];
      stack[sp - 1] = stack[sp - 1] < top;
      break;
    case OP_JMP:
      pc = insn->arg;
      break;
    case OP_JZ:
      if (stack[--sp] == 0)
        pc = insn->arg;
      break;
    default:
      return sp > 0 ? stack[sp - 1] : 0;
    }
  }
}

int main(void)
{
  return run(program) != bytecode_reference();
}

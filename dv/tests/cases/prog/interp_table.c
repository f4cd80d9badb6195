#include "runtime.h"
#include "bytecode.h"

#define STACK_DEPTH 16

struct machine {
  const struct bytecode *code;
  int pc;
  int sp;
  int running;
  int64_t stack[STACK_DEPTH];
  int64_t vars[VAR_COUNT];
};

typedef void (*handler_fn)(struct machine *vm, int32_t arg);

/* OPERATION HANDLERS */
static void op_halt(struct machine *vm, int32_t arg)
{
  (void)arg;
  vm->running = 0;
}

static void op_push(struct machine *vm, int32_t arg)
{
  vm->stack[vm->sp++] = arg;
}

static void op_load(struct machine *vm, int32_t arg)
{
  vm->stack[vm->sp++] = vm->vars[arg];
}

static void op_store(struct machine *vm, int32_t arg)
{
  vm->vars[arg] = vm->stack[--vm->sp];
}

static void op_add(struct machine *vm, int32_t arg)
{
  (void)arg;
  vm->sp--;
  vm->stack[vm->sp - 1] += vm->stack[vm->sp];
}

static void op_sub(struct machine *vm, int32_t arg)
{
  (void)arg;
  vm->sp--;
  vm->stack[vm->sp - 1] -= vm->stack[vm->sp];
}

static void op_mul(struct machine *vm, int32_t arg)
{
  (void)arg;
  vm->sp--;
  vm->stack[vm->sp - 1] *= vm->stack[vm->sp];
}

static void op_xor(struct machine *vm, int32_t arg)
{
  (void)arg;
  vm->sp--;
  vm->stack[vm->sp - 1] ^= vm->stack[vm->sp];
}

static void op_and(struct machine *vm, int32_t arg)
{
  (void)arg;
  vm->sp--;
  vm->stack[vm->sp - 1] &= vm->stack[vm->sp];
}

static void op_shr(struct machine *vm, int32_t arg)
{
  vm->stack[vm->sp - 1] >>= arg;
}

static void op_dup(struct machine *vm, int32_t arg)
{
  (void)arg;
  vm->stack[vm->sp] = vm->stack[vm->sp - 1];
  vm->sp++;
}

static void op_lt(struct machine *vm, int32_t arg)
{
  (void)arg;
  vm->sp--;
  vm->stack[vm->sp - 1] = vm->stack[vm->sp - 1] < vm->stack[vm->sp];
}

static void op_jmp(struct machine *vm, int32_t arg)
{
  vm->pc = arg;
}

static void op_jz(struct machine *vm, int32_t arg)
{
  if (vm->stack[--vm->sp] == 0)
    vm->pc = arg;
}

static const handler_fn handlers[OP_COUNT] = {
  [OP_HALT] = op_halt,
  [OP_PUSH] = op_push,
  [OP_LOAD] = op_load,
  [OP_STORE] = op_store,
  [OP_ADD] = op_add,
  [OP_SUB] = op_sub,
  [OP_MUL] = op_mul,
  [OP_XOR] = op_xor,
  [OP_AND] = op_and,
  [OP_SHR] = op_shr,
  [OP_DUP] = op_dup,
  [OP_LT] = op_lt,
  [OP_JMP] = op_jmp,
  [OP_JZ] = op_jz,
};

/* DISPATCH LOOP */
static int64_t run(struct machine *vm)
{
  vm->running = 1;
  while (vm->running) {
    const struct bytecode *insn = &vm->code[vm->pc++];

    handlers[insn->op](vm, insn->arg);
  }
  return vm->sp > 0 ? vm->stack[vm->sp - 1] : 0;
}

int main(void)
{
  static struct machine vm = {.code = program};

  return run(&vm) != bytecode_reference();
}

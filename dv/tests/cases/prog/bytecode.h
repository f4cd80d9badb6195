#ifndef BYTECODE_H
#define BYTECODE_H

#include <stdint.h>

enum opcode {
  OP_HALT,
  OP_PUSH,
  OP_LOAD,
  OP_STORE,
  OP_ADD,
  OP_SUB,
  OP_MUL,
  OP_XOR,
  OP_AND,
  OP_SHR,
  OP_DUP,
  OP_LT,
  OP_JMP,
  OP_JZ,
  OP_COUNT
};

struct bytecode {
  uint8_t op;
  int32_t arg;
};

#define VAR_I    0
#define VAR_HASH 1
#define VAR_ODD  2
#define VAR_COUNT 3

#define LOOP_COUNT 100

/*
 * for (i = 0; i < LOOP_COUNT; i++) {
 *   hash = (hash * 31 ^ i) & 0xffffff;
 *   if (hash >> 3 & 1)
 *     odd += hash & 7;
 * }
 */
static const struct bytecode program[] = {
  /* 0 */  {OP_PUSH, 0},
  /* 1 */  {OP_STORE, VAR_I},
  /* 2 */  {OP_PUSH, 0x1234},
  /* 3 */  {OP_STORE, VAR_HASH},

  /* 4 */  {OP_LOAD, VAR_I},
  /* 5 */  {OP_PUSH, LOOP_COUNT},
  /* 6 */  {OP_LT, 0},
  /* 7 */  {OP_JZ, 32},

  /* 8 */  {OP_LOAD, VAR_HASH},
  /* 9 */  {OP_PUSH, 31},
  /* 10 */ {OP_MUL, 0},
  /* 11 */ {OP_LOAD, VAR_I},
  /* 12 */ {OP_XOR, 0},
  /* 13 */ {OP_PUSH, 0xffffff},
  /* 14 */ {OP_AND, 0},
  /* 15 */ {OP_DUP, 0},
  /* 16 */ {OP_STORE, VAR_HASH},

  /* 17 */ {OP_SHR, 3},
  /* 18 */ {OP_PUSH, 1},
  /* 19 */ {OP_AND, 0},
  /* 20 */ {OP_JZ, 27},
  /* 21 */ {OP_LOAD, VAR_ODD},
  /* 22 */ {OP_LOAD, VAR_HASH},
  /* 23 */ {OP_PUSH, 7},
  /* 24 */ {OP_AND, 0},
  /* 25 */ {OP_ADD, 0},
  /* 26 */ {OP_STORE, VAR_ODD},

  /* 27 */ {OP_LOAD, VAR_I},
  /* 28 */ {OP_PUSH, 1},
  /* 29 */ {OP_ADD, 0},
  /* 30 */ {OP_STORE, VAR_I},
  /* 31 */ {OP_JMP, 4},

  /* 32 */ {OP_LOAD, VAR_ODD},
  /* 33 */ {OP_LOAD, VAR_HASH},
  /* 34 */ {OP_SUB, 0},
  /* 35 */ {OP_HALT, 0},
};

/* Same computation in C, for the self-check. */
static int64_t bytecode_reference(void)
{
  int64_t hash = 0x1234;
  int64_t odd = 0;

  for (int64_t i = 0; i < LOOP_COUNT; i++) {
    hash = ((hash * 31) ^ i) & 0xffffff;
    if ((hash >> 3) & 1)
      odd += hash & 7;
  }
  return odd - hash;
}

#endif

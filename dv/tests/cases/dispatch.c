#include "common.h"

enum { OP_PUSH, OP_ADD, OP_SUB, OP_MUL, OP_DUP, OP_SWAP, OP_DROP, OP_XOR, OP_SHL, OP_JNZ, OP_DEC, OP_HALT };

static const u8 program[] = {
  OP_PUSH, 20,
  OP_PUSH, 1,
  OP_SWAP,
  OP_DUP,
  OP_PUSH, 3,
  OP_MUL,
  OP_PUSH, 5,
  OP_XOR,
  OP_SWAP,
  OP_DROP,
  OP_SWAP,
  OP_DEC,
  OP_DUP,
  OP_JNZ, 4,
  OP_DROP,
  OP_HALT,
};

static i64 stack[32];

__attribute__((noinline)) static i64 interpret(const u8 *code)
{
  int sp = 0;
  u32 pc = 0;
  for (;;) {
    u8 op = code[pc++];
    switch (op) {
    case OP_PUSH: stack[sp++] = code[pc++]; break;
    case OP_ADD: sp--; stack[sp - 1] += stack[sp]; break;
    case OP_SUB: sp--; stack[sp - 1] -= stack[sp]; break;
    case OP_MUL: sp--; stack[sp - 1] *= stack[sp]; break;
    case OP_DUP: stack[sp] = stack[sp - 1]; sp++; break;
    case OP_SWAP: { i64 t = stack[sp - 1]; stack[sp - 1] = stack[sp - 2]; stack[sp - 2] = t; } break;
    case OP_DROP: sp--; break;
    case OP_XOR: sp--; stack[sp - 1] ^= stack[sp]; break;
    case OP_SHL: sp--; stack[sp - 1] <<= stack[sp]; break;
    case OP_JNZ: { u8 target = code[pc++]; sp--; if (stack[sp]) pc = target; } break;
    case OP_DEC: stack[sp - 1]--; break;
    case OP_HALT: return sp ? stack[sp - 1] : 0;
    default: return -1;
    }
  }
}

typedef u32 (*handler_t)(u32, u32);

__attribute__((noinline)) static u32 h_add(u32 a, u32 b) { return a + b; }
__attribute__((noinline)) static u32 h_sub(u32 a, u32 b) { return a - b; }
__attribute__((noinline)) static u32 h_xor(u32 a, u32 b) { return a ^ b; }
__attribute__((noinline)) static u32 h_rot(u32 a, u32 b) { return (a << (b & 31)) | (a >> ((32 - b) & 31)); }
__attribute__((noinline)) static u32 h_min(u32 a, u32 b) { return a < b ? a : b; }

static handler_t handlers[] = { h_add, h_sub, h_xor, h_rot, h_min };

static volatile handler_t selected;

int main(void)
{
  u32 seed = 7;
  u32 acc = 1;
  int errors = 0;

  /* switch dispatch */
  i64 result = 0;
  for (int i = 0; i < 6; i++)
    result += interpret(program);
  errors += result < 0;

  /* pattern-driven and random function-pointer calls */
  for (int i = 0; i < 400; i++) {
    u32 pick = (i & 3) == 3 ? (lcg_next(&seed) >> 13) % 5 : (u32)(i & 1);
    selected = handlers[pick];
    acc = selected(acc, (u32)i + 1);
  }
  sink(acc);

  return errors;
}

#include "common.h"

/* register machine with a compare flag, interpreted by a switch loop */
enum {
  OP_LI,
  OP_MOV,
  OP_ADD,
  OP_SUB,
  OP_MUL,
  OP_AND,
  OP_SHR,
  OP_ADDI,
  OP_CMP,
  OP_CMPI,
  OP_BLT,
  OP_BEQ,
  OP_BNE,
  OP_JMP,
  OP_LD,
  OP_ST,
  OP_HALT
};

typedef struct {
  u8 op;
  u8 a;
  u8 b;
  i8 imm;
} insn_t;

#define REGS 8
#define MEM_WORDS 64
#define PRIME_LIMIT 90
#define PRIME_COUNT 24
#define COLLATZ_LIMIT 60

static i32 vm_mem[MEM_WORDS];

/* r0 = candidate, r1 = divisor, r2 = product, r3 = prime count, r4 = limit, r7 = step */
static const insn_t primes[] = {
  { OP_LI, 0, 0, 3 },      /* 0 */
  { OP_LI, 3, 0, 1 },      /* 1 */
  { OP_LI, 1, 0, 3 },      /* 2: outer */
  { OP_MOV, 2, 1, 0 },     /* 3: inner */
  { OP_MUL, 2, 1, 0 },     /* 4 */
  { OP_CMP, 0, 2, 0 },     /* 5 */
  { OP_BLT, 0, 0, 11 },    /* 6: divisor squared above candidate, so prime */
  { OP_MOV, 5, 0, 0 },     /* 7: remainder by repeated subtraction */
  { OP_MOV, 6, 1, 0 },     /* 8 */
  { OP_CMP, 5, 6, 0 },     /* 9: sub loop */
  { OP_BLT, 0, 0, 3 },     /* 10 */
  { OP_SUB, 5, 6, 0 },     /* 11 */
  { OP_JMP, 0, 0, -3 },    /* 12 */
  { OP_CMPI, 5, 0, 0 },    /* 13 */
  { OP_BEQ, 0, 0, 4 },     /* 14: divisible, so composite */
  { OP_ADDI, 1, 0, 2 },    /* 15 */
  { OP_JMP, 0, 0, -13 },   /* 16 */
  { OP_ADDI, 3, 0, 1 },    /* 17: prime */
  { OP_ADDI, 0, 0, 2 },    /* 18: next candidate */
  { OP_CMP, 0, 4, 0 },     /* 19 */
  { OP_BLT, 0, 0, -18 },   /* 20 */
  { OP_HALT, 0, 0, 0 },    /* 21 */
};

/* collatz steps of r0 = 1 .. r4, stored in memory by start value modulo 64 */
static const insn_t collatz[] = {
  { OP_LI, 0, 0, 1 },      /* 0 */
  { OP_MOV, 1, 0, 0 },     /* 1: outer */
  { OP_LI, 2, 0, 0 },      /* 2 */
  { OP_CMPI, 1, 0, 1 },    /* 3: step loop */
  { OP_BEQ, 0, 0, 11 },    /* 4 */
  { OP_MOV, 5, 1, 0 },     /* 5 */
  { OP_AND, 5, 7, 0 },     /* 6: r7 holds 1 */
  { OP_CMPI, 5, 0, 0 },    /* 7 */
  { OP_BNE, 0, 0, 3 },     /* 8 */
  { OP_SHR, 1, 7, 0 },     /* 9: even */
  { OP_JMP, 0, 0, 3 },     /* 10 */
  { OP_MUL, 1, 6, 0 },     /* 11: odd, r6 holds 3 */
  { OP_ADD, 1, 7, 0 },     /* 12 */
  { OP_ADDI, 2, 0, 1 },    /* 13 */
  { OP_JMP, 0, 0, -11 },   /* 14 */
  { OP_ST, 2, 0, 0 },      /* 15 */
  { OP_ADDI, 0, 0, 1 },    /* 16 */
  { OP_CMP, 0, 4, 0 },     /* 17 */
  { OP_BLT, 0, 0, -17 },   /* 18 */
  { OP_HALT, 0, 0, 0 },    /* 19 */
};

__attribute__((noinline)) static u32 run(const insn_t *code, i32 *regs)
{
  u32 pc = 0;
  u32 steps = 0;
  int flag = 0;
  for (;;) {
    const insn_t *in = &code[pc++];
    steps++;
    switch (in->op) {
    case OP_LI: regs[in->a] = in->imm; break;
    case OP_MOV: regs[in->a] = regs[in->b]; break;
    case OP_ADD: regs[in->a] += regs[in->b]; break;
    case OP_SUB: regs[in->a] -= regs[in->b]; break;
    case OP_MUL: regs[in->a] *= regs[in->b]; break;
    case OP_AND: regs[in->a] &= regs[in->b]; break;
    case OP_SHR: regs[in->a] >>= regs[in->b]; break;
    case OP_ADDI: regs[in->a] += in->imm; break;
    case OP_CMP: flag = regs[in->a] < regs[in->b] ? -1 : regs[in->a] > regs[in->b]; break;
    case OP_CMPI: flag = regs[in->a] < in->imm ? -1 : regs[in->a] > in->imm; break;
    case OP_BLT: if (flag < 0) pc += in->imm - 1; break;
    case OP_BEQ: if (flag == 0) pc += in->imm - 1; break;
    case OP_BNE: if (flag != 0) pc += in->imm - 1; break;
    case OP_JMP: pc += in->imm - 1; break;
    case OP_LD: regs[in->a] = vm_mem[regs[in->b] & (MEM_WORDS - 1)]; break;
    case OP_ST: vm_mem[regs[in->b] & (MEM_WORDS - 1)] = regs[in->a]; break;
    case OP_HALT: return steps;
    default: return 0;
    }
  }
}

static u32 collatz_steps(u32 n)
{
  u32 steps = 0;
  while (n != 1) {
    n = n & 1 ? 3 * n + 1 : n >> 1;
    steps++;
  }
  return steps;
}

int main(void)
{
  i32 regs[REGS];
  int errors = 0;

  for (int i = 0; i < REGS; i++)
    regs[i] = 0;
  regs[4] = PRIME_LIMIT;
  errors += run(primes, regs) == 0;
  errors += regs[3] != PRIME_COUNT;

  for (int i = 0; i < REGS; i++)
    regs[i] = 0;
  regs[4] = COLLATZ_LIMIT;
  regs[6] = 3;
  regs[7] = 1;
  errors += run(collatz, regs) == 0;
  for (u32 n = COLLATZ_LIMIT > MEM_WORDS ? COLLATZ_LIMIT - MEM_WORDS : 1; n < COLLATZ_LIMIT; n++)
    errors += (u32)vm_mem[n & (MEM_WORDS - 1)] != collatz_steps(n);

  return errors;
}

#include "isa_case.h"

#ifndef RESTART
#define RESTART 0
#endif

#define VTYPE "e" ISA_STR(SEW) ", " ISA_STR(LMUL) ", tu, mu"

int main(void) {
  unsigned long vlenb = isa_begin(ISA_STR(CASE), SEED);
  unsigned long scalar;
  unsigned long avl = AVL;
  unsigned long vstart = RESTART;
  unsigned long vl;
  unsigned long vtype;
  unsigned long end_vstart;

  if (!vlenb) {
    return 1;
  }
  scalar = ((unsigned long)isa_random() << 32) | isa_random();
  printf("op vmv.s.x v8 x vm 1\n");
  printf("scalar %016lx\n", scalar);

  __asm__ volatile(ISA_LOAD_FILE
                   "vsetvli t0, %[avl], " VTYPE "\n"
                   "csrw vstart, %[vstart]\n"
                   "vmv.s.x v8, %[scalar]\n"
                   "csrr %[vl], vl\n"
                   "csrr %[vtype], vtype\n"
                   "csrr %[end], vstart\n" ISA_STORE_FILE
                   : [vl] "=&r"(vl), [vtype] "=&r"(vtype),
                     [end] "=&r"(end_vstart)
                   : [in] "r"(isa_in), [out] "r"(isa_out),
                     [step] "r"(8 * vlenb), [avl] "r"(avl),
                     [vstart] "r"(vstart), [scalar] "r"(scalar)
                   : "t0", "t1", ISA_VECTOR_CLOBBERS);

  isa_end(vtype, avl, vstart, vl, end_vstart, vlenb);
  return 0;
}

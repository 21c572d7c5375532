#include "isa_case.h"

#ifndef RESTART
#define RESTART 0
#endif

#if MASKED
#define MASK_SUFFIX ", v0.t"
#else
#define MASK_SUFFIX ""
#endif

#define VTYPE "e" ISA_STR(SEW) ", " ISA_STR(LMUL) ", tu, mu"

/* Copy vs2 into vs1 at random elements so that compares see both results */
static void make_equal_elements(unsigned long vlenb) {
  unsigned long bytes = SEW / 8;
  unsigned long offset;

  for (offset = 0; offset < 8 * vlenb; offset += bytes) {
    if (isa_random() & 1) {
      memcpy(isa_in + 24 * vlenb + offset, isa_in + 16 * vlenb + offset,
             bytes);
    }
  }
}

int main(void) {
  unsigned long vlenb = isa_begin(ISA_STR(CASE), SEED);
  unsigned long vlmax;
  unsigned long avl;
  unsigned long vstart = 0;
  unsigned long vl;
  unsigned long vtype;
  unsigned long end_vstart;

  if (!vlenb) {
    return 1;
  }
  make_equal_elements(vlenb);
  __asm__ volatile("vsetvli %0, x0, " VTYPE : "=r"(vlmax) : : "vl", "vtype");
  avl = vlmax > 2 ? vlmax - 1 - vlmax / 4 : 1;

  /* RESTART 1 resumes two thirds in, RESTART 2 at vl itself */
  if (RESTART == 1) {
    vstart = avl > 1 ? 2 * avl / 3 : 0;
  } else if (RESTART == 2) {
    vstart = avl;
  }
  printf("op " ISA_STR(OP) " v8 v16 v24 vm %d\n", MASKED ? 0 : 1);

  __asm__ volatile(ISA_LOAD_FILE
                   "vsetvli t0, %[avl], " VTYPE "\n"
                   "csrw vstart, %[vstart]\n"
                   ISA_STR(OP) " v8, v16, v24" MASK_SUFFIX "\n"
                   "csrr %[vl], vl\n"
                   "csrr %[vtype], vtype\n"
                   "csrr %[end], vstart\n" ISA_STORE_FILE
                   : [vl] "=&r"(vl), [vtype] "=&r"(vtype),
                     [end] "=&r"(end_vstart)
                   : [in] "r"(isa_in), [out] "r"(isa_out),
                     [step] "r"(8 * vlenb), [avl] "r"(avl),
                     [vstart] "r"(vstart)
                   : "t0", "t1", ISA_VECTOR_CLOBBERS);

  isa_end(vtype, avl, vstart, vl, end_vstart, vlenb);
  return 0;
}

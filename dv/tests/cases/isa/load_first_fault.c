#include <sys/mman.h>
#include <unistd.h>

#include "isa_case.h"

#if MASKED
#define MASK_SUFFIX ", v0.t"
#else
#define MASK_SUFFIX ""
#endif

#define LOAD_OP "vle" ISA_STR(EEW) "ff.v"
#define VTYPE "e" ISA_STR(EEW) ", " ISA_STR(LMUL) ", tu, mu"

int main(void) {
  unsigned long vlenb = isa_begin(ISA_STR(CASE), SEED);
  long page = sysconf(_SC_PAGESIZE);
  unsigned long vlmax;
  unsigned long avl;
  unsigned long mapped;
  unsigned long vl;
  unsigned long vtype;
  unsigned long end_vstart;
  uint8_t *pages;
  uint8_t *base;

  if (!vlenb || page <= 0) {
    return 1;
  }
  __asm__ volatile("vsetvli %0, x0, " VTYPE : "=r"(vlmax) : : "vl", "vtype");
  avl = vlmax;
  mapped = vlmax / 2 + 1;

  /* Element 0 stays active, so only a later element can fault, and one of
   * the two elements past the page is active, so the load is always cut */
  isa_in[0] |= 1;
  if (mapped + 1 < vlmax) {
    isa_in[(mapped + 1) / 8] |= (uint8_t)(1u << ((mapped + 1) % 8));
  }

  pages = mmap(NULL, 2 * page, PROT_READ | PROT_WRITE,
               MAP_PRIVATE | MAP_ANONYMOUS, -1, 0);
  if (pages == MAP_FAILED) {
    printf("error mmap\n");
    return 1;
  }
  isa_fill(pages, page);
  base = pages + page - mapped * (EEW / 8);
  printf("op " LOAD_OP " v8 mem vm %d\n", MASKED ? 0 : 1);
  printf("mapped %08lx\n", mapped);
  isa_print_bytes("mem", base, mapped * (EEW / 8));
  fflush(stdout);

  /* Nothing may map the hole between here and the load */
  if (munmap(pages + page, page) != 0) {
    printf("error munmap\n");
    return 1;
  }

  __asm__ volatile(ISA_LOAD_FILE
                   "vsetvli t0, %[avl], " VTYPE "\n"
                   LOAD_OP " v8, (%[base])" MASK_SUFFIX "\n"
                   "csrr %[vl], vl\n"
                   "csrr %[vtype], vtype\n"
                   "csrr %[end], vstart\n" ISA_STORE_FILE
                   : [vl] "=&r"(vl), [vtype] "=&r"(vtype),
                     [end] "=&r"(end_vstart)
                   : [in] "r"(isa_in), [out] "r"(isa_out),
                     [step] "r"(8 * vlenb), [avl] "r"(avl),
                     [base] "r"(base)
                   : "t0", "t1", ISA_VECTOR_CLOBBERS);

  isa_end(vtype, avl, 0, vl, end_vstart, vlenb);
  return 0;
}

#include <sys/mman.h>
#include <unistd.h>

#include "isa_case.h"

/* KIND 0 is a segment load, 1 a segment store and 2 a fault-only-first
 * segment load that runs into an unmapped page */
#ifndef RESTART
#define RESTART 0
#endif

#if MASKED
#define MASK_SUFFIX ", v0.t"
#else
#define MASK_SUFFIX ""
#endif

#if KIND == 1
#define SEG_OP "vsseg" ISA_STR(NF) "e" ISA_STR(EEW) ".v"
#elif KIND == 2
#define SEG_OP "vlseg" ISA_STR(NF) "e" ISA_STR(EEW) "ff.v"
#else
#define SEG_OP "vlseg" ISA_STR(NF) "e" ISA_STR(EEW) ".v"
#endif

#define VTYPE "e" ISA_STR(SEW) ", " ISA_STR(LMUL) ", tu, mu"
#define SEGMENT_BYTES (NF * EEW / 8)

static uint8_t isa_mem[8 * ISA_MAX_VLENB];

int main(void) {
  unsigned long vlenb = isa_begin(ISA_STR(CASE), SEED);
  long page = sysconf(_SC_PAGESIZE);
  unsigned long vlmax;
  unsigned long avl;
  unsigned long vstart = 0;
  unsigned long mapped = 0;
  unsigned long bytes;
  unsigned long vl;
  unsigned long vtype;
  unsigned long end_vstart;
  uint8_t *pages = NULL;
  uint8_t *base = isa_mem;

  if (!vlenb || page <= 0) {
    return 1;
  }
  __asm__ volatile("vsetvli %0, x0, " VTYPE : "=r"(vlmax) : : "vl", "vtype");
  avl = vlmax > 2 ? vlmax - vlmax / 4 : vlmax;
  if (RESTART) {
    vstart = avl / 3;
  }
  bytes = avl * SEGMENT_BYTES;
  if (bytes > sizeof(isa_mem)) {
    printf("error %lu memory bytes\n", bytes);
    return 1;
  }

  /* Segment 0 stays active, and one of the two past the page is active, so
   * the fault-only-first load is always cut */
  if (KIND == 2) {
    mapped = avl / 2 + 1;
    isa_in[0] |= 1;
    if (mapped + 1 < avl) {
      isa_in[(mapped + 1) / 8] |= (uint8_t)(1u << ((mapped + 1) % 8));
    }
    pages = mmap(NULL, 2 * page, PROT_READ | PROT_WRITE,
                 MAP_PRIVATE | MAP_ANONYMOUS, -1, 0);
    if (pages == MAP_FAILED) {
      printf("error mmap\n");
      return 1;
    }
    bytes = mapped * SEGMENT_BYTES;
    base = pages + page - bytes;
    printf("mapped %08lx\n", mapped);
  }
  isa_fill(base, bytes);
  printf("op " SEG_OP " v8 mem vm %d\n", MASKED ? 0 : 1);
  isa_print_bytes("mem", base, bytes);
  fflush(stdout);

  /* Nothing may map the hole between here and the load */
  if (KIND == 2 && munmap(pages + page, page) != 0) {
    printf("error munmap\n");
    return 1;
  }

  __asm__ volatile(ISA_LOAD_FILE
                   "vsetvli t0, %[avl], " VTYPE "\n"
                   "csrw vstart, %[vstart]\n"
                   SEG_OP " v8, (%[base])" MASK_SUFFIX "\n"
                   "csrr %[vl], vl\n"
                   "csrr %[vtype], vtype\n"
                   "csrr %[end], vstart\n" ISA_STORE_FILE
                   : [vl] "=&r"(vl), [vtype] "=&r"(vtype),
                     [end] "=&r"(end_vstart)
                   : [in] "r"(isa_in), [out] "r"(isa_out),
                     [step] "r"(8 * vlenb), [avl] "r"(avl),
                     [vstart] "r"(vstart), [base] "r"(base)
                   : "t0", "t1", ISA_VECTOR_CLOBBERS);

  if (KIND == 1) {
    isa_print_bytes("stored", base, bytes);
  }
  isa_end(vtype, avl, vstart, vl, end_vstart, vlenb);
  return 0;
}

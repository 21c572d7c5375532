#ifndef ISA_CASE_H
#define ISA_CASE_H

#include <stdint.h>
#include <stdio.h>
#include <string.h>

#define ISA_STR_(x) #x
#define ISA_STR(x) ISA_STR_(x)

/* VLEN up to 8192 */
#define ISA_MAX_VLENB 1024

/* Every asm block names the whole vector state, so the compiler keeps none of
 * its own values there across a case. */
#define ISA_VECTOR_CLOBBERS                                                    \
  "v0", "v1", "v2", "v3", "v4", "v5", "v6", "v7", "v8", "v9", "v10", "v11",    \
      "v12", "v13", "v14", "v15", "v16", "v17", "v18", "v19", "v20", "v21",    \
      "v22", "v23", "v24", "v25", "v26", "v27", "v28", "v29", "v30", "v31",    \
      "vl", "vtype", "memory"

/* Load v0 to v31 from in, then run the case body */
#define ISA_LOAD_FILE                                                          \
  "vsetvli t0, x0, e8, m8, tu, mu\n"                                           \
  "mv t1, %[in]\n"                                                             \
  "vl8re8.v v0, (t1)\n"                                                        \
  "add t1, t1, %[step]\n"                                                      \
  "vl8re8.v v8, (t1)\n"                                                        \
  "add t1, t1, %[step]\n"                                                      \
  "vl8re8.v v16, (t1)\n"                                                       \
  "add t1, t1, %[step]\n"                                                      \
  "vl8re8.v v24, (t1)\n"

/* Whole-register stores do not depend on vtype or vl */
#define ISA_STORE_FILE                                                         \
  "mv t1, %[out]\n"                                                            \
  "vs8r.v v0, (t1)\n"                                                          \
  "add t1, t1, %[step]\n"                                                      \
  "vs8r.v v8, (t1)\n"                                                          \
  "add t1, t1, %[step]\n"                                                      \
  "vs8r.v v16, (t1)\n"                                                         \
  "add t1, t1, %[step]\n"                                                      \
  "vs8r.v v24, (t1)\n"

static uint8_t isa_in[32 * ISA_MAX_VLENB];
static uint8_t isa_out[32 * ISA_MAX_VLENB];

static unsigned long isa_vlenb(void) {
  unsigned long value;

  __asm__ volatile("csrr %0, vlenb" : "=r"(value));
  return value;
}

static uint32_t isa_state;

static uint32_t isa_random(void) {
  isa_state ^= isa_state << 13;
  isa_state ^= isa_state >> 17;
  isa_state ^= isa_state << 5;
  return isa_state;
}

static void isa_fill(uint8_t *bytes, size_t count) {
  size_t index;

  for (index = 0; index < count; index++) {
    bytes[index] = (uint8_t)isa_random();
  }
}

static void isa_print_bytes(const char *label, const uint8_t *bytes,
                            size_t count) {
  size_t index;

  printf("%s ", label);
  for (index = 0; index < count; index++) {
    printf("%02x", bytes[index]);
  }
  printf("\n");
}

static void isa_print_file(const char *kind, const uint8_t *file,
                           unsigned long vlenb) {
  char label[16];
  int reg;

  for (reg = 0; reg < 32; reg++) {
    snprintf(label, sizeof(label), "%s v%d", kind, reg);
    isa_print_bytes(label, file + reg * vlenb, vlenb);
  }
}

/* Random register file, seeded per case so each case has its own data */
static unsigned long isa_begin(const char *name, uint32_t seed) {
  unsigned long vlenb = isa_vlenb();

  isa_state = seed ? seed : 1;
  if (vlenb > ISA_MAX_VLENB) {
    printf("error vlenb %lu above %d\n", vlenb, ISA_MAX_VLENB);
    return 0;
  }
  isa_fill(isa_in, 32 * vlenb);
  printf("case %s\n", name);
  printf("vlenb %08lx\n", vlenb);
  return vlenb;
}

static void isa_end(unsigned long vtype, unsigned long avl,
                    unsigned long vstart, unsigned long vl,
                    unsigned long end_vstart, unsigned long vlenb) {
  printf("vtype %016lx\n", vtype);
  printf("avl %08lx\n", avl);
  printf("vstart %08lx\n", vstart);
  printf("vl %08lx\n", vl);
  printf("end_vstart %08lx\n", end_vstart);
  isa_print_file("in", isa_in, vlenb);
  isa_print_file("out", isa_out, vlenb);
  printf("done\n");
}

#endif

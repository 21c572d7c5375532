#include <stdarg.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "dvr_model.h"

#define MAX_VLENB 1024  /* VLEN 8192 */
#define FILE_BYTES (32 * MAX_VLENB)
#define MEM_BYTES (8 * MAX_VLENB)
#define LINE_CHARS (2 * MEM_BYTES + 64)

enum operation {
  OP_NONE,
  OP_VADD,
  OP_VWADD,
  OP_VMSEQ,
  OP_VMV_S_X,
  OP_LOAD_FF
};

/* FIELDS OF ONE PROGRAM OUTPUT */
typedef struct {
  char name[64];
  unsigned long vlenb;
  enum operation op;
  int load_eew_code;
  int vd;
  int vs2;
  int vs1;
  int vm;
  uint64_t vtype;
  unsigned long avl;
  unsigned long vstart;
  unsigned long vl;
  unsigned long end_vstart;
  uint64_t scalar;
  unsigned long mapped;
  uint8_t mem[MEM_BYTES];
  unsigned long mem_bytes;
  uint8_t in[FILE_BYTES];
  uint8_t out[FILE_BYTES];
  uint32_t in_seen;
  uint32_t out_seen;
  unsigned seen;
} isa_case;

#define SEEN_VLENB 0x001u
#define SEEN_OP 0x002u
#define SEEN_VTYPE 0x004u
#define SEEN_AVL 0x008u
#define SEEN_VSTART 0x010u
#define SEEN_VL 0x020u
#define SEEN_END 0x040u
#define SEEN_SCALAR 0x080u
#define SEEN_MAPPED 0x100u
#define SEEN_MEM 0x200u
#define SEEN_DONE 0x400u
#define SEEN_NAME 0x800u

/* Derived from vtype and the case */
typedef struct {
  int vsew;
  int vlmul;
  int sew;
  int lmul_log;
  long vlmax;
  int issue_vl;    /* vl given to the unit */
  int final_vl;    /* vl after a fault-only-first trim */
  int src_code;    /* EEW code of vs1 and vs2 */
  int dest_code;
  int dest_bytes;  /* 0 for the mask layout */
} replay_plan;

static isa_case current;
static char failure[512];
static FILE *detail;

static void fail(const char *format, ...) {
  va_list args;

  if (failure[0]) {
    return;
  }
  va_start(args, format);
  vsnprintf(failure, sizeof(failure), format, args);
  va_end(args);
}

/* PARSING */

static int hex_digit(int c) {
  if (c >= '0' && c <= '9') {
    return c - '0';
  }
  if (c >= 'a' && c <= 'f') {
    return c - 'a' + 10;
  }
  if (c >= 'A' && c <= 'F') {
    return c - 'A' + 10;
  }
  return -1;
}

static int parse_bytes(const char *text, uint8_t *bytes, unsigned long count) {
  unsigned long index;

  for (index = 0; index < count; index++) {
    int high = hex_digit(text[2 * index]);
    int low = high < 0 ? -1 : hex_digit(text[2 * index + 1]);
    if (high < 0 || low < 0) {
      return -1;
    }
    bytes[index] = (uint8_t)(high * 16 + low);
  }
  return text[2 * count] == '\0' ? 0 : -1;
}

static int parse_hex(const char *text, uint64_t *value) {
  char *end;

  if (!*text) {
    return -1;
  }
  *value = strtoull(text, &end, 16);
  return *end == '\0' ? 0 : -1;
}

static int parse_register(const char *text, int *reg) {
  char *end;
  long value;

  if (text[0] != 'v') {
    return -1;
  }
  value = strtol(text + 1, &end, 10);
  if (end == text + 1 || *end || value < 0 || value > 31) {
    return -1;
  }
  *reg = (int)value;
  return 0;
}

/* op NAME VD [VS2 VS1 | x | mem] vm VM */
static int parse_op(char *rest) {
  char *words[7];
  int count = 0;
  char *word = strtok(rest, " ");

  while (word && count < 7) {
    words[count++] = word;
    word = strtok(NULL, " ");
  }
  if (word || count < 5 || strcmp(words[count - 2], "vm") != 0 ||
      parse_register(words[1], &current.vd)) {
    return -1;
  }
  current.vs2 = -1;
  current.vs1 = -1;

  if (count == 6 && strcmp(words[0], "vadd.vv") == 0) {
    current.op = OP_VADD;
  } else if (count == 6 && strcmp(words[0], "vwadd.vv") == 0) {
    current.op = OP_VWADD;
  } else if (count == 6 && strcmp(words[0], "vmseq.vv") == 0) {
    current.op = OP_VMSEQ;
  } else if (count == 5 && strcmp(words[0], "vmv.s.x") == 0 &&
             strcmp(words[2], "x") == 0) {
    current.op = OP_VMV_S_X;
  } else if (count == 5 && strcmp(words[2], "mem") == 0) {
    int code;
    for (code = 0; code < 4; code++) {
      char name[16];
      snprintf(name, sizeof(name), "vle%dff.v", 8 << code);
      if (strcmp(words[0], name) == 0) {
        break;
      }
    }
    if (code == 4) {
      return -1;
    }
    current.op = OP_LOAD_FF;
    current.load_eew_code = code;
  } else {
    return -1;
  }
  if (count == 6 && (parse_register(words[2], &current.vs2) ||
                     parse_register(words[3], &current.vs1))) {
    return -1;
  }

  if (strcmp(words[count - 1], "0") == 0) {
    current.vm = 0;
  } else if (strcmp(words[count - 1], "1") == 0) {
    current.vm = 1;
  } else {
    return -1;
  }
  return 0;
}

static int parse_number(const char *rest, unsigned long *value, unsigned bit) {
  uint64_t number;

  if (parse_hex(rest, &number)) {
    return -1;
  }
  *value = (unsigned long)number;
  current.seen |= bit;
  return 0;
}

static int parse_line(char *line) {
  char *rest = strchr(line, ' ');
  int reg;

  if (strcmp(line, "done") == 0) {
    current.seen |= SEEN_DONE;
    return 0;
  }
  if (!rest) {
    return -1;
  }
  *rest++ = '\0';

  if (strcmp(line, "case") == 0) {
    if (strlen(rest) >= sizeof(current.name)) {
      return -1;
    }
    strcpy(current.name, rest);
    current.seen |= SEEN_NAME;
    return 0;
  }
  if (strcmp(line, "vlenb") == 0) {
    if (parse_number(rest, &current.vlenb, SEEN_VLENB) ||
        current.vlenb > MAX_VLENB || current.vlenb == 0) {
      return -1;
    }
    return 0;
  }
  if (strcmp(line, "op") == 0) {
    current.seen |= SEEN_OP;
    return parse_op(rest);
  }
  if (strcmp(line, "vtype") == 0) {
    current.seen |= SEEN_VTYPE;
    return parse_hex(rest, &current.vtype);
  }
  if (strcmp(line, "scalar") == 0) {
    current.seen |= SEEN_SCALAR;
    return parse_hex(rest, &current.scalar);
  }
  if (strcmp(line, "avl") == 0) {
    return parse_number(rest, &current.avl, SEEN_AVL);
  }
  if (strcmp(line, "vstart") == 0) {
    return parse_number(rest, &current.vstart, SEEN_VSTART);
  }
  if (strcmp(line, "vl") == 0) {
    return parse_number(rest, &current.vl, SEEN_VL);
  }
  if (strcmp(line, "end_vstart") == 0) {
    return parse_number(rest, &current.end_vstart, SEEN_END);
  }
  if (strcmp(line, "mapped") == 0) {
    return parse_number(rest, &current.mapped, SEEN_MAPPED);
  }
  if (strcmp(line, "mem") == 0) {
    current.mem_bytes = strlen(rest) / 2;
    if (current.mem_bytes > sizeof(current.mem)) {
      return -1;
    }
    current.seen |= SEEN_MEM;
    return parse_bytes(rest, current.mem, current.mem_bytes);
  }

  /* REGISTER LINES */
  if ((strcmp(line, "in") == 0 || strcmp(line, "out") == 0) &&
      (current.seen & SEEN_VLENB)) {
    char *bytes = strchr(rest, ' ');
    int input = line[0] == 'i';
    if (!bytes) {
      return -1;
    }
    *bytes++ = '\0';
    if (parse_register(rest, &reg)) {
      return -1;
    }
    if (input) {
      current.in_seen |= 1u << reg;
    } else {
      current.out_seen |= 1u << reg;
    }
    return parse_bytes(bytes, (input ? current.in : current.out) +
                                  (size_t)reg * current.vlenb,
                       current.vlenb);
  }
  return -1;
}

static int read_case(const char *path) {
  FILE *file = fopen(path, "r");
  static char line[LINE_CHARS];
  unsigned need = SEEN_NAME | SEEN_VLENB | SEEN_OP | SEEN_VTYPE | SEEN_AVL |
                  SEEN_VSTART | SEEN_VL | SEEN_END | SEEN_DONE;
  int number = 0;

  if (!file) {
    fail("cannot open %s", path);
    return -1;
  }
  memset(&current, 0, sizeof(current));
  while (fgets(line, sizeof(line), file)) {
    size_t length = strlen(line);
    number++;
    if (length && line[length - 1] == '\n') {
      line[--length] = '\0';
    } else if (!feof(file)) {
      fail("line %d too long", number);
      break;
    }
    if (current.seen & SEEN_DONE) {
      fail("line %d after done", number);
      break;
    }
    if (parse_line(line)) {
      fail("unparsed line %d", number);
      break;
    }
  }
  fclose(file);
  if (failure[0]) {
    return -1;
  }

  if (current.op == OP_VMV_S_X) {
    need |= SEEN_SCALAR;
  }
  if (current.op == OP_LOAD_FF) {
    need |= SEEN_MAPPED | SEEN_MEM;
  }
  if ((current.seen & need) != need || current.in_seen != 0xffffffffu ||
      current.out_seen != 0xffffffffu) {
    fail("output incomplete (fields %03x of %03x, in %08x, out %08x)",
         current.seen & need, need, current.in_seen, current.out_seen);
    return -1;
  }
  return 0;
}

/* ELEMENTS */

static int mask_bit(unsigned long element) {
  return (current.in[element / 8] >> (element % 8)) & 1;
}

static int active(unsigned long element) {
  return current.vm || mask_bit(element);
}

static uint64_t get_element(const uint8_t *file, int reg, unsigned long element,
                            int bytes) {
  const uint8_t *base = file + (size_t)reg * current.vlenb + element * bytes;
  uint64_t value = 0;
  int index;

  for (index = bytes - 1; index >= 0; index--) {
    value = (value << 8) | base[index];
  }
  return value;
}

static int64_t sign_extend(uint64_t value, int bits) {
  if (bits == 64) {
    return (int64_t)value;
  }
  if ((value >> (bits - 1)) & 1) {
    value |= ~((UINT64_C(1) << bits) - 1);
  }
  return (int64_t)value;
}

/* Result of one active body element at the destination EEW */
static uint64_t result_element(const replay_plan *plan, unsigned long element) {
  int bytes = plan->sew / 8;
  uint64_t a;
  uint64_t b;

  switch (current.op) {
    case OP_VADD:
      a = get_element(current.in, current.vs2, element, bytes);
      b = get_element(current.in, current.vs1, element, bytes);
      return a + b;
    case OP_VWADD:
      a = get_element(current.in, current.vs2, element, bytes);
      b = get_element(current.in, current.vs1, element, bytes);
      return (uint64_t)(sign_extend(a, plan->sew) + sign_extend(b, plan->sew));
    case OP_VMSEQ:
      a = get_element(current.in, current.vs2, element, bytes);
      b = get_element(current.in, current.vs1, element, bytes);
      return a == b;
    case OP_VMV_S_X:
      return current.scalar;
    case OP_LOAD_FF: {
      uint64_t value = 0;
      int size = plan->dest_bytes;
      int index;
      for (index = size - 1; index >= 0; index--) {
        value = (value << 8) | current.mem[element * size + index];
      }
      return value;
    }
    default:
      return 0;
  }
}

/* PLAN */

static int make_plan(replay_plan *plan) {
  int vta = (int)((current.vtype >> 6) & 1);
  int vma = (int)((current.vtype >> 7) & 1);
  long requested;
  unsigned long element;

  memset(plan, 0, sizeof(*plan));
  if (current.vtype >> 63) {
    fail("vill set, vtype %016llx", (unsigned long long)current.vtype);
    return -1;
  }
  if (vta || vma) {
    fail("program asked for an agnostic policy, vtype %016llx",
         (unsigned long long)current.vtype);
    return -1;
  }
  plan->vsew = (int)((current.vtype >> 3) & 7);
  plan->vlmul = (int)(current.vtype & 7);
  if (plan->vsew > 3 || plan->vlmul == 4) {
    fail("reserved vtype %016llx", (unsigned long long)current.vtype);
    return -1;
  }
  plan->sew = 8 << plan->vsew;
  plan->lmul_log = plan->vlmul < 4 ? plan->vlmul : plan->vlmul - 8;
  plan->vlmax = ((long)current.vlenb * 8 << (plan->lmul_log + 3)) /
                (8L * plan->sew);
  requested = (long)current.avl < plan->vlmax ? (long)current.avl : plan->vlmax;
  plan->issue_vl = (int)requested;
  plan->final_vl = (int)requested;
  plan->src_code = plan->vsew;

  switch (current.op) {
    case OP_VADD:
    case OP_VMV_S_X:
      plan->dest_code = plan->vsew;
      break;
    case OP_VWADD:
      if (plan->vsew == 3) {
        fail("widening at SEW 64");
        return -1;
      }
      plan->dest_code = plan->vsew + 1;
      break;
    case OP_VMSEQ:
      plan->dest_code = DVR_EEW_1;
      break;
    case OP_LOAD_FF:
      plan->dest_code = current.load_eew_code;
      break;
    default:
      fail("no operation");
      return -1;
  }
  plan->dest_bytes = plan->dest_code == DVR_EEW_1 ? 0 : 1 << plan->dest_code;

  /* First active element past the mapped page ends the load */
  if (current.op == OP_LOAD_FF) {
    if (current.vstart != 0 ||
        current.mem_bytes != current.mapped * (unsigned long)plan->dest_bytes) {
      fail("load case with vstart %lu or %lu memory bytes for %lu elements",
           current.vstart, current.mem_bytes, current.mapped);
      return -1;
    }
    for (element = current.mapped; element < (unsigned long)requested;
         element++) {
      if (active(element)) {
        plan->final_vl = (int)element;
        break;
      }
    }
  }

  if (current.vl != (unsigned long)plan->final_vl) {
    fail("vl %lu, expected %d (avl %lu, VLMAX %ld)", current.vl,
         plan->final_vl, current.avl, plan->vlmax);
    return -1;
  }
  if (current.end_vstart != 0) {
    fail("vstart %lu after the instruction, expected 0", current.end_vstart);
    return -1;
  }
  return 0;
}

/* MODEL STEPS */

static int step(dvr_core *model, int code, const char *what) {
  dvr_core_cycle(model, 1);
  if (code != DVR_ERR_NONE) {
    fail("model refused %s with code %d", what, code);
    return -1;
  }
  return 0;
}

static void all_enables(uint8_t enables[DVR_MAX_ENABLE_BYTES]) {
  memset(enables, 0xff, DVR_MAX_ENABLE_BYTES);
}

/* Every register takes its program input through a committed e8 m1 write */
static int seed_file(dvr_core *model) {
  uint8_t data[DVR_MAX_DBYTES];
  uint8_t enables[DVR_MAX_ENABLE_BYTES];
  int dbytes = dvr_core_dbytes(model);
  int wpr = dvr_core_wpr(model);
  int reg;
  int group;

  all_enables(enables);
  for (reg = 0; reg < 32; reg++) {
    dvr_issue_request request;
    int tag = dvr_core_expected_tag(model);

    memset(&request, 0, sizeof(request));
    request.tag = tag;
    request.vl = (int)current.vlenb;
    request.vm = 1;
    request.vd_en = 1;
    request.vd_reg = reg;
    if (step(model, dvr_core_issue(model, &request), "a seed issue")) {
      return -1;
    }
    for (group = 0; group < wpr; group++) {
      memset(data, 0, sizeof(data));
      memcpy(data, current.in + (size_t)reg * current.vlenb +
                       (size_t)group * dbytes, (size_t)dbytes);
      if (step(model, dvr_core_write(model, tag, group, data, enables, 1, 0),
               "a seed write")) {
        return -1;
      }
    }
    if (step(model, dvr_core_commit(model, tag), "a seed commit")) {
      return -1;
    }
  }
  return 0;
}

static void add_source(dvr_issue_request *request, int opnd, int reg,
                       int code) {
  request->src_en |= 1 << opnd;
  request->src_reg[opnd] = reg;
  request->src_eew[opnd] = code;
}

static void build_request(const replay_plan *plan, dvr_issue_request *request,
                          int tag) {
  memset(request, 0, sizeof(*request));
  request->tag = tag;
  request->spec = 1;
  request->vsew = plan->vsew;
  request->vlmul = plan->vlmul;
  request->vl = plan->issue_vl;
  request->vstart = (int)current.vstart;
  request->vm = current.vm;
  request->vd_en = 1;
  request->vd_reg = current.vd;
  request->vd_eew = plan->dest_code;
  request->vd_elem0 = current.op == OP_VMV_S_X;
  request->ld = current.op == OP_LOAD_FF;
  if (current.vs1 >= 0) {
    add_source(request, DVR_OPND_VS1, current.vs1, plan->src_code);
  }
  if (current.vs2 >= 0) {
    add_source(request, DVR_OPND_VS2, current.vs2, plan->src_code);
  }

  /* The compare merges into the old mask, so it reads it */
  if (current.op == OP_VMSEQ) {
    add_source(request, DVR_OPND_VS3, current.vd, DVR_EEW_1);
  }
}

/* Every operand group must come back as the program loaded it */
static int read_operands(dvr_core *model, int tag,
                         const dvr_issue_request *request) {
  static const int operands[4] = {DVR_OPND_VS1, DVR_OPND_VS2, DVR_OPND_VS3,
                                  DVR_OPND_MASK};
  uint8_t data[DVR_MAX_DBYTES];
  uint8_t known[DVR_MAX_DBYTES];
  int dbytes = dvr_core_dbytes(model);
  int index;

  for (index = 0; index < 4; index++) {
    int opnd = operands[index];
    int reg = opnd == DVR_OPND_MASK ? 0 : request->src_reg[opnd];
    int first;
    int last;
    int group;
    if (opnd == DVR_OPND_MASK ? request->vm
                              : !((request->src_en >> opnd) & 1)) {
      continue;
    }
    if (step(model, dvr_core_body(model, tag, opnd, &first, &last),
             "a body query")) {
      return -1;
    }
    for (group = first; group <= last; group++) {
      const uint8_t *expected =
          current.in + (size_t)reg * current.vlenb + (size_t)group * dbytes;
      if (step(model, dvr_core_read(model, tag, opnd, group, data, known),
               "a read")) {
        return -1;
      }
      if (memcmp(data, expected, (size_t)dbytes) != 0 ||
          memchr(known, 0, (size_t)dbytes)) {
        fail("operand %d group %d read back differs from the input", opnd,
             group);
        return -1;
      }
    }
  }
  return 0;
}

/* Bytes outside the active elements carry a marker that must never land */
static uint8_t poison(int byte) { return (uint8_t)(0xa5 ^ byte); }

static void group_data(const replay_plan *plan, int dbytes, int group,
                       uint8_t data[DVR_MAX_DBYTES],
                       uint8_t enables[DVR_MAX_ENABLE_BYTES]) {
  unsigned long vstart = current.vstart;
  unsigned long issue_vl = (unsigned long)plan->issue_vl;
  int byte;

  memset(data, 0, DVR_MAX_DBYTES);
  memset(enables, 0, DVR_MAX_ENABLE_BYTES);

  /* MASK LAYOUT */
  /* Bytes that straddle vstart or vl carry the old bits around the results */
  if (plan->dest_bytes == 0) {
    for (byte = 0; byte < dbytes; byte++) {
      unsigned long position = (unsigned long)group * dbytes + byte;
      uint8_t value = current.in[(size_t)current.vd * current.vlenb + position];
      int bit;
      for (bit = 0; bit < 8; bit++) {
        unsigned long element = position * 8 + bit;
        if (element >= vstart && element < issue_vl &&
            active(element)) {
          value = (uint8_t)((value & ~(1u << bit)) |
                            (result_element(plan, element) << bit));
        }
      }
      if (position * 8 + 7 < vstart || position * 8 >= issue_vl) {
        value = poison(byte);
      }
      data[byte] = value;
      enables[byte / 8] |= (uint8_t)(1u << (byte % 8));
    }
    return;
  }

  /* ELEMENT LAYOUT */
  for (byte = 0; byte < dbytes; byte++) {
    unsigned long position = (unsigned long)group * dbytes + byte;
    unsigned long element = position / plan->dest_bytes;
    int slot = (int)(element % (unsigned long)(dbytes / plan->dest_bytes));
    int shift = 8 * (int)(position % plan->dest_bytes);
    int load_done = current.op != OP_LOAD_FF ||
                    element < (unsigned long)plan->final_vl;
    int body = element >= vstart && element < issue_vl;

    if (current.op == OP_VMV_S_X) {
      body = element == 0;
    }
    if (body && active(element) && load_done) {
      data[byte] = (uint8_t)(result_element(plan, element) >> shift);
    } else {
      data[byte] = poison(byte);
    }

    /* Tail and prestart enables stay set, since the body range masks them */
    if (active(element)) {
      enables[slot / 8] |= (uint8_t)(1u << (slot % 8));
    }
  }
}

static int write_destination(dvr_core *model, const replay_plan *plan,
                             int tag) {
  uint8_t data[DVR_MAX_DBYTES];
  uint8_t enables[DVR_MAX_ENABLE_BYTES];
  int dbytes = dvr_core_dbytes(model);
  int first;
  int last;
  int group;

  if (step(model, dvr_core_body(model, tag, DVR_OPND_DEST, &first, &last),
           "a destination body query")) {
    return -1;
  }

  /* Loads return through the load port, up to the group of the fault */
  if (current.op == OP_LOAD_FF && plan->final_vl < plan->issue_vl) {
    int fault_group = (int)(((long)plan->final_vl * plan->dest_bytes - 1) /
                            dbytes);
    if (last > fault_group) {
      last = fault_group;
    }
  }
  for (group = first; group <= last; group++) {
    int port = current.op == OP_LOAD_FF ? -1 : group % 2;
    group_data(plan, dbytes, group, data, enables);
    if (step(model, dvr_core_write(model, tag, group, data, enables, 1, port),
             "a destination write")) {
      return -1;
    }
  }
  return 0;
}

static int replay(dvr_core *model, const replay_plan *plan) {
  dvr_issue_request request;
  int tag = dvr_core_expected_tag(model);

  build_request(plan, &request, tag);
  if (step(model, dvr_core_issue(model, &request), "the issue") ||
      read_operands(model, tag, &request) ||
      write_destination(model, plan, tag)) {
    return -1;
  }
  if (plan->final_vl < plan->issue_vl) {
    return step(model, dvr_core_kill(model, tag, 1, plan->final_vl),
                "the fault");
  }
  return step(model, dvr_core_commit(model, tag), "the commit");
}

/* COMPARISON */

static void print_register(const char *label, const uint8_t *bytes,
                           int count) {
  int index;

  fprintf(detail, "  %s ", label);
  for (index = 0; index < count; index++) {
    fprintf(detail, "%02x", bytes[index]);
  }
  fprintf(detail, "\n");
}

static int compare_file(dvr_core *model) {
  uint8_t seen[MAX_VLENB];
  uint8_t known_all[MAX_VLENB];
  uint8_t data[DVR_MAX_DBYTES];
  uint8_t known[DVR_MAX_DBYTES];
  int dbytes = dvr_core_dbytes(model);
  int wpr = dvr_core_wpr(model);
  int mismatches = 0;
  int reg;
  int group;

  for (reg = 0; reg < 32; reg++) {
    const uint8_t *expected = current.out + (size_t)reg * current.vlenb;
    for (group = 0; group < wpr; group++) {
      dvr_core_peek(model, reg, group, data, known);
      memcpy(seen + group * dbytes, data, (size_t)dbytes);
      memcpy(known_all + group * dbytes, known, (size_t)dbytes);
    }
    if (memcmp(seen, expected, current.vlenb) != 0 ||
        memchr(known_all, 0, current.vlenb)) {
      char label[48];
      if (!mismatches) {
        fail("v%d differs from the simulator", reg);
      }
      mismatches++;
      snprintf(label, sizeof(label), "v%-2d simulator", reg);
      print_register(label, expected, (int)current.vlenb);
      snprintf(label, sizeof(label), "v%-2d model    ", reg);
      print_register(label, seen, (int)current.vlenb);
      snprintf(label, sizeof(label), "v%-2d known    ", reg);
      print_register(label, known_all, (int)current.vlenb);
    }
  }
  return mismatches ? -1 : 0;
}

/* KNOWN SIMULATOR DIFFERENCES */

/* The simulator writes element 0 of vmv.s.x whenever vstart < vl, while the
 * prestart rule keeps it when vstart is not 0. The case passes only when the
 * simulator output differs from the prestart rule in exactly those bytes. */
static int apply_vmv_prestart(const replay_plan *plan) {
  size_t base = (size_t)current.vd * current.vlenb;
  int bytes = plan->sew / 8;
  int index;

  if (current.op != OP_VMV_S_X || current.vstart == 0 ||
      current.vstart >= (unsigned long)plan->issue_vl) {
    fail("known difference vmv-prestart does not apply to this case");
    return -1;
  }
  for (index = 0; index < bytes; index++) {
    if (current.out[base + index] != (uint8_t)(current.scalar >> (8 * index))) {
      fail("known difference vmv-prestart no longer seen in the simulator");
      return -1;
    }
    current.out[base + index] = current.in[base + index];
  }
  return 0;
}

static const char *known_difference;

static const dvr_config config_small = {256, 2, 4, 64, 5, 2, 32, 32};
static const dvr_config config_lane1 = {128, 1, 2, 64, 4, 2, 16, 32};

static int run_case(const char *config_name, const char *path) {
  const dvr_config *config;
  replay_plan plan;
  dvr_core *model = NULL;

  if (strcmp(config_name, "small") == 0) {
    config = &config_small;
  } else if (strcmp(config_name, "lane1") == 0) {
    config = &config_lane1;
  } else {
    fail("unknown build %s", config_name);
    return -1;
  }
  if (read_case(path) || make_plan(&plan)) {
    return -1;
  }
  if (known_difference) {
    if (strcmp(known_difference, "vmv-prestart") != 0) {
      fail("unknown difference %s", known_difference);
      return -1;
    }
    if (apply_vmv_prestart(&plan)) {
      return -1;
    }
  }
  if ((long)current.vlenb * 8 != config->vlen) {
    fail("program ran at VLEN %lu, build %s has %d", current.vlenb * 8,
         config_name, config->vlen);
    return -1;
  }
  model = dvr_core_new(config);
  if (!model) {
    fail("cannot build the model");
    return -1;
  }
  dvr_core_set_log(model, detail);
  if (seed_file(model) == 0 && replay(model, &plan) == 0) {
    if (dvr_core_in_flight(model) != 0) {
      fail("%d tags still in flight", dvr_core_in_flight(model));
    } else if (dvr_core_errors(model) != 0) {
      fail("model reported %d hazard violations", dvr_core_errors(model));
    } else {
      compare_file(model);
    }
  }
  dvr_core_free(model);
  return failure[0] ? -1 : 0;
}

/* Details follow the verdict line, so they are held until the end */
static void flush_detail(void) {
  char buffer[512];
  size_t count;

  rewind(detail);
  while ((count = fread(buffer, 1, sizeof(buffer), detail)) > 0) {
    fwrite(buffer, 1, count, stdout);
  }
  fclose(detail);
}

int main(int argc, char **argv) {
  int result;

  if (argc == 5 && strcmp(argv[3], "--known") == 0) {
    known_difference = argv[4];
  } else if (argc != 3) {
    fprintf(stderr, "usage: %s small|lane1 OUTPUT [--known DIFFERENCE]\n",
            argv[0]);
    return 2;
  }
  detail = tmpfile();
  if (!detail) {
    printf("FAIL %s %s: no temporary file\n", argv[2], argv[1]);
    return 1;
  }
  result = run_case(argv[1], argv[2]);
  if (result) {
    printf("FAIL %s %s: %s\n", current.name[0] ? current.name : argv[2],
           argv[1], failure);
  } else {
    printf("PASS %s %s%s%s%s\n", current.name, argv[1],
           known_difference ? " (known simulator difference " : "",
           known_difference ? known_difference : "",
           known_difference ? ")" : "");
  }
  flush_detail();
  return result ? 1 : 0;
}

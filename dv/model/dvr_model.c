#include "dvr_model.h"

#include <stdlib.h>
#include <string.h>

/* BYTE STATES OF A WRITE OVERLAY */
#define BYTE_NONE 0
#define BYTE_VALUE 1
#define BYTE_UNKNOWN 2

typedef struct {
  int declared;
  int xlane;
  int elem0;
  int reg;
  int eew_bits;  /* 1 for the mask layout */
  int first;
  int last;      /* below first when the body is empty */
  int fields;    /* 1 unless a segment operand */
  int field_groups;  /* groups from one field to the next */
  int step;      /* reads done, segment-first */
  int released;  /* cross-lane operand done */
  int span_bytes;
} dvr_operand;

typedef struct {
  int declared;
  int elem0;
  int reg;
  int eew_bits;
  int first;
  int last;
  int fields;
  int field_groups;
  int groups;  /* groups 0 to the last field's last, those outside the bodies
                  closed at issue */
  uint8_t *closed;
  uint8_t *state;
  uint8_t *data;
  uint8_t *saved;  /* group written with a byte while speculative */
} dvr_destination;

typedef struct dvr_record {
  struct dvr_record *older;
  struct dvr_record *younger;
  int tag;
  int spec;
  int refused;
  int committed;
  int held;      /* owns the slot of its tag */
  int load;      /* issued with the load flag */
  int finished;  /* done by a fault or a kill that kept its writes */
  int vl;
  int vstart;
  int reserve[DVR_MAX_SUBLOGS];  /* undo entries per sub-log */
  dvr_operand operand[4];
  dvr_destination dest;
} dvr_record;

struct dvr_core {
  dvr_config config;
  int dlen;
  int dbytes;
  int wpr;
  int ngrp;
  int nsub;
  int sub_depth;
  int nwords;
  FILE *log;
  uint8_t *image;
  uint8_t *known;
  uint8_t *restore_pending;
  uint64_t *fold_stamp;  /* cycle of the last fold plus one, 0 for never */
  uint64_t cycle;
  int kill_this_cycle;
  dvr_record *oldest;
  dvr_record *youngest;
  dvr_record *slot[DVR_TAGS];
  int expected_tag;
  int errors;
};

/* HELPERS */

static int is_power_of_two(int value) {
  return value > 0 && (value & (value - 1)) == 0;
}

static int log2_int(int value) {
  int result = 0;
  while ((1 << result) < value) {
    result++;
  }
  return result;
}

static int eew_bits_of(int code) {
  return code == DVR_EEW_1 ? 1 : 8 << code;
}

static int bit_of(const uint8_t *bits, int index) {
  return (bits[index / 8] >> (index % 8)) & 1;
}

static void body_range(const dvr_core *model, int eew_bits, int elem0,
                       int is_dest, int vstart, int vl, int *first,
                       int *last) {
  long dlen = model->dlen;

  if (elem0) {
    if (!is_dest || vstart < vl) {
      *first = 0;
      *last = 0;
    } else {
      *first = 0;
      *last = -1;
    }
    return;
  }
  if (vstart >= vl) {
    *first = 0;
    *last = -1;
    return;
  }
  *first = (int)((long)vstart * eew_bits / dlen);
  *last = (int)(((long)vl * eew_bits + dlen - 1) / dlen) - 1;
}

static int body_empty(int first, int last) { return last < first; }

/* SEGMENT FIELDS */

/* Groups from one field to the next, max(1, EMUL) x WPR, or every group
   for an ordinary operand so that its one field holds them all. */
static int field_groups_of(const dvr_core *model, int fields, int emul_log) {
  if (fields <= 1) {
    return model->ngrp;
  }
  return emul_log > 0 ? model->wpr << emul_log : model->wpr;
}

static int in_field_body(int group, int first, int last, int fields,
                         int field_groups) {
  int field = group / field_groups;
  int inner = group % field_groups;

  return group >= 0 && field < fields && inner >= first && inner <= last;
}

/* First group past the last field's body, for a body that is not empty */
static int span_end(int last, int fields, int field_groups) {
  return (fields - 1) * field_groups + last + 1;
}

static int in_span(int group, int first, int last, int fields,
                   int field_groups) {
  return group >= first && group < span_end(last, fields, field_groups);
}

/* Reads of an operand go segment-first: every field of one group of the
   body, then the next group. */
static int read_count(const dvr_operand *operand) {
  if (body_empty(operand->first, operand->last)) {
    return 0;
  }
  return (operand->last - operand->first + 1) * operand->fields;
}

static int read_group(const dvr_operand *operand, int step) {
  int field = step % operand->fields;
  int inner = operand->first + step / operand->fields;

  return field * operand->field_groups + inner;
}

static void report(dvr_core *model, const char *kind, const char *text) {
  model->errors++;
  if (model->log) {
    fprintf(model->log, "dvr_model: %s violation, %s\n", kind, text);
    fflush(model->log);
  }
}

/* SETUP */

const char *dvr_core_config_error(const dvr_config *config) {
  int wpr;

  if (!is_power_of_two(config->lanes) || config->lanes > 16) {
    return "LANES must be a power of two from 1 to 16";
  }
  if (!is_power_of_two(config->vlen) || config->vlen < 128 ||
      config->vlen > 8192 || config->vlen < 64 * config->lanes) {
    return "VLEN must be a power of two from 128 to 8192 and at least 64 x LANES";
  }
  wpr = config->vlen / (64 * config->lanes);
  if (!is_power_of_two(config->banks) || config->banks < 2 ||
      config->banks > 16 || config->banks > 32 * wpr) {
    return "BANKS must be a power of two from 2 to 16 and at most 32 x WPR";
  }
  if (config->elen != 32 && config->elen != 64) {
    return "ELEN must be 32 or 64";
  }
  if (config->nr < 3 || config->nr > 8) {
    return "NR must be 3 to 8";
  }
  if (config->nw < 1 || config->nw > 4) {
    return "NW must be 1 to 4";
  }
  if (!is_power_of_two(config->undo_depth) || config->undo_depth < 8 ||
      config->undo_depth > 256) {
    return "UNDO_DEPTH must be a power of two from 8 to 256";
  }
  if (config->nregs != 32 && config->nregs != 4) {
    return "NREGS must be 32 or 4";
  }
  return NULL;
}

dvr_core *dvr_core_new(const dvr_config *config) {
  dvr_core *model;
  size_t bytes;

  if (dvr_core_config_error(config)) {
    return NULL;
  }
  model = (dvr_core *)calloc(1, sizeof(*model));
  if (!model) {
    return NULL;
  }
  model->config = *config;
  model->dlen = 64 * config->lanes;
  model->dbytes = model->dlen / 8;
  model->wpr = config->vlen / model->dlen;
  model->ngrp = 8 * model->wpr;
  model->nsub = config->banks < config->undo_depth ? config->banks
                                                   : config->undo_depth;
  model->sub_depth = config->undo_depth / model->nsub;
  model->nwords = config->nregs * model->wpr;
  model->log = stderr;

  bytes = (size_t)model->nwords * (size_t)model->dbytes;
  model->image = (uint8_t *)calloc(bytes, 1);
  model->known = (uint8_t *)calloc(bytes, 1);
  model->restore_pending = (uint8_t *)calloc(bytes, 1);
  model->fold_stamp = (uint64_t *)calloc(bytes, sizeof(uint64_t));
  if (!model->image || !model->known || !model->restore_pending ||
      !model->fold_stamp) {
    dvr_core_free(model);
    return NULL;
  }
  return model;
}

static void free_record(dvr_record *record) {
  free(record->dest.closed);
  free(record->dest.state);
  free(record->dest.data);
  free(record->dest.saved);
  free(record);
}

static void unlink_record(dvr_core *model, dvr_record *record) {
  if (record->older) {
    record->older->younger = record->younger;
  } else {
    model->oldest = record->younger;
  }
  if (record->younger) {
    record->younger->older = record->older;
  } else {
    model->youngest = record->older;
  }
  if (record->held && model->slot[record->tag] == record) {
    model->slot[record->tag] = NULL;
  }
}

void dvr_core_free(dvr_core *model) {
  dvr_record *record;

  if (!model) {
    return;
  }
  while ((record = model->oldest) != NULL) {
    unlink_record(model, record);
    free_record(record);
  }
  free(model->image);
  free(model->known);
  free(model->restore_pending);
  free(model->fold_stamp);
  free(model);
}

void dvr_core_set_log(dvr_core *model, FILE *log) { model->log = log; }

/* RESET */

void dvr_core_reset(dvr_core *model) {
  dvr_record *record;
  size_t bytes = (size_t)model->nwords * (size_t)model->dbytes;
  size_t index;
  int group;
  int byte;

  /* Writes of dropped instructions may or may not have reached the banks */
  while ((record = model->oldest) != NULL) {
    dvr_destination *dest = &record->dest;
    for (group = 0; group < dest->groups; group++) {
      for (byte = 0; byte < model->dbytes; byte++) {
        if (dest->state[group * model->dbytes + byte] != BYTE_NONE) {
          index = ((size_t)dest->reg * model->wpr + group) * model->dbytes +
                  byte;
          model->known[index] = 0;
        }
      }
    }
    unlink_record(model, record);
    free_record(record);
  }

  /* Restores still draining and folds still in the write queues are lost */
  for (index = 0; index < bytes; index++) {
    if (model->restore_pending[index]) {
      model->known[index] = 0;
    }
    if (model->fold_stamp[index] != 0 &&
        model->cycle + 1 - model->fold_stamp[index] < DVR_SETTLE_CYCLES) {
      model->known[index] = 0;
    }
    model->restore_pending[index] = 0;
    model->fold_stamp[index] = 0;
  }

  memset(model->slot, 0, sizeof(model->slot));
  model->expected_tag = 0;
  model->kill_this_cycle = 0;
}

void dvr_core_cycle(dvr_core *model, int kill_ready) {
  size_t bytes = (size_t)model->nwords * (size_t)model->dbytes;

  /* The kill handshake itself sees ready high, so it cannot end a drain */
  if (kill_ready && !model->kill_this_cycle) {
    memset(model->restore_pending, 0, bytes);
  }
  model->kill_this_cycle = 0;
  model->cycle++;
}

/* DERIVED VALUES */

int dvr_core_dlen(const dvr_core *model) { return model->dlen; }
int dvr_core_dbytes(const dvr_core *model) { return model->dbytes; }
int dvr_core_wpr(const dvr_core *model) { return model->wpr; }
int dvr_core_ngrp(const dvr_core *model) { return model->ngrp; }

/* PROGRAM ORDER */

static void overlay_word(const dvr_core *model, const dvr_record *record,
                         int word, uint8_t *data, uint8_t *known) {
  const dvr_destination *dest = &record->dest;
  int group = word - dest->reg * model->wpr;
  int byte;

  if (!dest->declared || group < 0 || group >= dest->groups) {
    return;
  }
  for (byte = 0; byte < model->dbytes; byte++) {
    int position = group * model->dbytes + byte;
    if (dest->state[position] == BYTE_VALUE) {
      data[byte] = dest->data[position];
      known[byte] = 1;
    } else if (dest->state[position] == BYTE_UNKNOWN) {
      data[byte] = 0;
      known[byte] = 0;
    }
  }
}

/* Image overlaid by every instruction older than reader, oldest first */
static void program_value(const dvr_core *model, const dvr_record *reader,
                          int word, uint8_t *data, uint8_t *known) {
  const dvr_record *record;
  size_t base = (size_t)word * model->dbytes;

  memcpy(data, model->image + base, model->dbytes);
  memcpy(known, model->known + base, model->dbytes);
  for (record = model->oldest; record && record != reader;
       record = record->younger) {
    overlay_word(model, record, word, data, known);
  }
}

/* Older instruction that still has the group of word open */
static const dvr_record *open_writer(const dvr_core *model,
                                     const dvr_record *reader, int word) {
  const dvr_record *record;

  for (record = model->oldest; record && record != reader;
       record = record->younger) {
    const dvr_destination *dest = &record->dest;
    int group = word - dest->reg * model->wpr;
    if (record->finished || !dest->declared) {
      continue;
    }
    if (group >= 0 && group < dest->groups && !dest->closed[group]) {
      return record;
    }
  }
  return NULL;
}

static int span_groups(const dvr_core *model, const dvr_operand *operand) {
  return (operand->span_bytes + model->dbytes - 1) / model->dbytes;
}

/* Older instruction that has still to read word */
static const dvr_record *pending_reader(const dvr_core *model,
                                        const dvr_record *writer, int word) {
  const dvr_record *record;
  int index;

  for (record = model->oldest; record && record != writer;
       record = record->younger) {
    if (record->finished) {
      continue;
    }
    for (index = 0; index < 4; index++) {
      const dvr_operand *operand = &record->operand[index];
      int group = word - operand->reg * model->wpr;
      if (!operand->declared) {
        continue;
      }
      if (operand->xlane) {
        if (!operand->released && group >= 0 &&
            group < span_groups(model, operand)) {
          return record;
        }
      } else if (operand->step < read_count(operand) &&
                 group >= operand->first + operand->step / operand->fields &&
                 group < span_end(operand->last, operand->fields,
                                  operand->field_groups)) {
        /* A segment operand holds every group from its next one on, in
           every field, until it is read to its end. */
        return record;
      }
    }
  }
  return NULL;
}

/* RETIRE */

static int is_complete(const dvr_record *record) {
  int index;
  int group;

  if (record->refused || record->finished) {
    return 1;
  }
  for (group = 0; group < record->dest.groups; group++) {
    if (!record->dest.closed[group]) {
      return 0;
    }
  }
  for (index = 0; index < 4; index++) {
    const dvr_operand *operand = &record->operand[index];
    if (!operand->declared) {
      continue;
    }
    if (operand->xlane ? !operand->released
                       : operand->step < read_count(operand)) {
      return 0;
    }
  }
  return 1;
}

static void fold(dvr_core *model, const dvr_record *record) {
  const dvr_destination *dest = &record->dest;
  int group;
  int byte;

  for (group = 0; group < dest->groups; group++) {
    for (byte = 0; byte < model->dbytes; byte++) {
      int position = group * model->dbytes + byte;
      size_t index =
          ((size_t)dest->reg * model->wpr + group) * model->dbytes + byte;
      if (dest->state[position] == BYTE_VALUE) {
        model->image[index] = dest->data[position];
        model->known[index] = 1;
        model->fold_stamp[index] = model->cycle + 1;
      } else if (dest->state[position] == BYTE_UNKNOWN) {
        model->image[index] = 0;
        model->known[index] = 0;
        model->fold_stamp[index] = model->cycle + 1;
      }
    }
  }
}

/* Free the slots of finished instructions, then fold the oldest ones */
static void settle(dvr_core *model) {
  dvr_record *record;

  for (record = model->oldest; record; record = record->younger) {
    if (record->held && record->committed && is_complete(record)) {
      model->slot[record->tag] = NULL;
      record->held = 0;
    }
  }
  while ((record = model->oldest) != NULL && !record->held) {
    fold(model, record);
    unlink_record(model, record);
    free_record(record);
  }
}

/* ISSUE */

static int undo_skew(const dvr_core *model, int reg) {
  int banks = model->config.banks;
  int ratio = banks / model->wpr;
  int value = reg >> log2_int(ratio > 1 ? ratio : 1);
  int sum = 0;

  while (value > 0) {
    sum += value % banks;
    value /= banks;
  }
  return sum % banks;
}

/* Body groups of every field per sub-log */
static void undo_counts(const dvr_core *model, int reg, int first, int last,
                        int fields, int field_groups,
                        int count[DVR_MAX_SUBLOGS]) {
  int field;
  int group;

  memset(count, 0, sizeof(int) * DVR_MAX_SUBLOGS);
  for (field = 0; field < fields; field++) {
    for (group = first; group <= last; group++) {
      int word = reg * model->wpr + field * field_groups + group;
      int bank = (word + undo_skew(model, word / model->wpr)) %
                 model->config.banks;
      count[bank % model->nsub]++;
    }
  }
}

static int undo_overflow(const dvr_core *model, int reg, int first, int last,
                         int fields, int field_groups) {
  int count[DVR_MAX_SUBLOGS];
  int index;

  undo_counts(model, reg, first, last, fields, field_groups, count);
  for (index = 0; index < model->nsub; index++) {
    if (count[index] > model->sub_depth) {
      return 1;
    }
  }
  return 0;
}

static int has_uncommitted(const dvr_core *model) {
  const dvr_record *record;

  for (record = model->oldest; record; record = record->younger) {
    if (!record->committed) {
      return 1;
    }
  }
  return 0;
}

/* log2 of EMUL, 0 for the mask layout and element-0 operands */
static int emul_log_of(const dvr_issue_request *request, int code, int elem0) {
  int lmul_log = request->vlmul < 4 ? request->vlmul : request->vlmul - 8;

  if (code == DVR_EEW_1 || elem0) {
    return 0;
  }
  return lmul_log + code - request->vsew;
}

typedef struct {
  int declared;
  int reg;
  int code;
  int elem0;
  int fields;
} issue_operand;

static int issue_check(const dvr_core *model,
                       const dvr_issue_request *request) {
  issue_operand list[4];
  int count = 0;
  int sew;
  int lmul_log;
  int index;
  long vlmax;

  for (index = 0; index < 3; index++) {
    if ((request->src_en >> index) & 1) {
      list[count].declared = 1;
      list[count].reg = request->src_reg[index];
      list[count].code = request->src_eew[index];
      list[count].elem0 = (request->src_elem0 >> index) & 1;
      list[count].fields = index == DVR_OPND_VS3 ? request->nf + 1 : 1;
      count++;
    }
  }
  if (request->vd_en) {
    list[count].declared = 1;
    list[count].reg = request->vd_reg;
    list[count].code = request->vd_eew;
    list[count].elem0 = request->vd_elem0 != 0;
    list[count].fields = request->nf + 1;
    count++;
  }

  /* VTYPE */
  if (request->vill || request->vsew < 0 || request->vsew > 3 ||
      request->vlmul < 0 || request->vlmul > 7 || request->vlmul == 4) {
    return DVR_ERR_VILL;
  }
  sew = 8 << request->vsew;
  lmul_log = request->vlmul < 4 ? request->vlmul : request->vlmul - 8;

  /* ELEMENT WIDTHS */
  if (sew > model->config.elen) {
    return DVR_ERR_SEW;
  }
  for (index = 0; index < count; index++) {
    int code = list[index].code;
    if (code < 0 || code > DVR_EEW_1) {
      return DVR_ERR_SEW;
    }
    if (code != DVR_EEW_1 && eew_bits_of(code) > model->config.elen) {
      return DVR_ERR_SEW;
    }
  }

  /* EMUL */
  for (index = 0; index < count; index++) {
    int emul_log = lmul_log + list[index].code - request->vsew;
    if (list[index].code == DVR_EEW_1 || list[index].elem0) {
      continue;
    }
    if (emul_log < -3 || emul_log > 3) {
      return DVR_ERR_EMUL;
    }
  }

  /* SEGMENT FIELDS */
  for (index = 0; index < count; index++) {
    int emul_log =
        emul_log_of(request, list[index].code, list[index].elem0);
    int regs = emul_log > 0 ? 1 << emul_log : 1;
    if (list[index].fields > 1 && list[index].fields * regs > 8) {
      return DVR_ERR_EMUL;
    }
  }

  /* ALIGNMENT */
  for (index = 0; index < count; index++) {
    int regs = 1;
    if (list[index].reg < 0 || list[index].reg >= model->config.nregs) {
      return DVR_ERR_ALIGN;
    }
    if (list[index].elem0) {
      if (list[index].reg + list[index].fields > model->config.nregs) {
        return DVR_ERR_ALIGN;
      }
      continue;
    }
    if (list[index].code != DVR_EEW_1) {
      int emul_log = lmul_log + list[index].code - request->vsew;
      regs = emul_log > 0 ? 1 << emul_log : 1;
    }
    if (list[index].reg % regs != 0 ||
        list[index].reg + regs * list[index].fields > model->config.nregs) {
      return DVR_ERR_ALIGN;
    }
  }

  /* VL */
  vlmax = ((long)model->config.vlen << (lmul_log + 3)) / (8L * sew);
  if (request->vl < 0 || request->vl > vlmax) {
    return DVR_ERR_VL;
  }

  /* TAG AND ORDER */
  if (request->tag != model->expected_tag) {
    return DVR_ERR_TAG;
  }
  if (!request->spec && has_uncommitted(model)) {
    return DVR_ERR_NONSPEC;
  }

  /* UNDO */
  if (request->spec && request->vd_en) {
    int first;
    int last;
    int bits = eew_bits_of(request->vd_eew);
    body_range(model, bits, request->vd_elem0, 1, request->vstart,
               request->vl, &first, &last);
    if (!body_empty(first, last) &&
        undo_overflow(model, request->vd_reg, first, last, request->nf + 1,
                      field_groups_of(model, request->nf + 1,
                                      emul_log_of(request, request->vd_eew,
                                                  request->vd_elem0)))) {
      return DVR_ERR_UNDO;
    }
  }

  /* SEGMENT OPERANDS */
  if (request->nf > 0 && (request->src_en & 4) &&
      (request->vd_en || (request->src_xlane & 4))) {
    return DVR_ERR_OPERAND;
  }
  return DVR_ERR_NONE;
}

static int span_of(const dvr_core *model, const dvr_issue_request *request,
                   int code, int elem0) {
  int lmul_log = request->vlmul < 4 ? request->vlmul : request->vlmul - 8;
  int emul_log;
  int register_bytes = model->config.vlen / 8;

  if (code == DVR_EEW_1 || elem0) {
    return register_bytes;
  }
  emul_log = lmul_log + code - request->vsew;
  return emul_log >= 0 ? register_bytes << emul_log
                       : register_bytes >> -emul_log;
}

static void fill_operand(const dvr_core *model, dvr_operand *operand,
                         const dvr_issue_request *request, int reg, int code,
                         int elem0, int xlane, int fields) {
  operand->declared = 1;
  operand->xlane = xlane;
  operand->elem0 = elem0;
  operand->reg = reg;
  operand->eew_bits = eew_bits_of(code);
  body_range(model, operand->eew_bits, elem0, 0, request->vstart, request->vl,
             &operand->first, &operand->last);
  operand->fields = fields;
  operand->field_groups =
      field_groups_of(model, fields, emul_log_of(request, code, elem0));
  operand->step = 0;
  operand->span_bytes = span_of(model, request, code, elem0);
  operand->released = 0;
}

static int fill_destination(const dvr_core *model, dvr_destination *dest,
                            const dvr_issue_request *request) {
  int group;
  size_t bytes;

  dest->declared = 1;
  dest->elem0 = request->vd_elem0 != 0;
  dest->reg = request->vd_reg;
  dest->eew_bits = eew_bits_of(request->vd_eew);
  body_range(model, dest->eew_bits, dest->elem0, 1, request->vstart,
             request->vl, &dest->first, &dest->last);
  dest->fields = request->nf + 1;
  dest->field_groups = field_groups_of(
      model, dest->fields,
      emul_log_of(request, request->vd_eew, request->vd_elem0));
  dest->groups = body_empty(dest->first, dest->last)
                     ? 0
                     : (dest->fields - 1) * dest->field_groups + dest->last + 1;
  if (dest->groups == 0) {
    return 0;
  }
  bytes = (size_t)dest->groups * model->dbytes;
  dest->closed = (uint8_t *)calloc((size_t)dest->groups, 1);
  dest->state = (uint8_t *)calloc(bytes, 1);
  dest->data = (uint8_t *)calloc(bytes, 1);
  dest->saved = (uint8_t *)calloc((size_t)dest->groups, 1);
  if (!dest->closed || !dest->state || !dest->data || !dest->saved) {
    return -1;
  }
  for (group = 0; group < dest->groups; group++) {
    dest->closed[group] = !in_field_body(group, dest->first, dest->last,
                                         dest->fields, dest->field_groups);
  }
  return 0;
}

int dvr_core_issue(dvr_core *model, const dvr_issue_request *request) {
  dvr_record *record;
  int code;
  int index;

  if (model->slot[model->expected_tag]) {
    return DVR_SLOT_BUSY;
  }
  code = issue_check(model, request);

  record = (dvr_record *)calloc(1, sizeof(*record));
  if (!record) {
    return DVR_NOT_READY;
  }
  record->tag = model->expected_tag;
  record->spec = request->spec != 0;
  record->vl = request->vl;
  record->vstart = request->vstart;
  record->refused = code != DVR_ERR_NONE;
  record->load = request->ld != 0;
  if (!record->refused) {
    for (index = 0; index < 3; index++) {
      if ((request->src_en >> index) & 1) {
        fill_operand(model, &record->operand[index], request,
                     request->src_reg[index], request->src_eew[index],
                     (request->src_elem0 >> index) & 1,
                     (request->src_xlane >> index) & 1,
                     index == DVR_OPND_VS3 ? request->nf + 1 : 1);
      }
    }
    if (!request->vm) {
      fill_operand(model, &record->operand[DVR_OPND_MASK], request, 0,
                   DVR_EEW_1, 0, 0, 1);
    }
    if (request->vd_en && fill_destination(model, &record->dest, request)) {
      free_record(record);
      return DVR_NOT_READY;
    }
    if (record->spec && record->dest.groups > 0) {
      undo_counts(model, record->dest.reg, record->dest.first,
                  record->dest.last, record->dest.fields,
                  record->dest.field_groups, record->reserve);
    }
  }

  record->held = 1;
  record->older = model->youngest;
  if (model->youngest) {
    model->youngest->younger = record;
  } else {
    model->oldest = record;
  }
  model->youngest = record;
  model->slot[record->tag] = record;
  model->expected_tag = (model->expected_tag + 1) % DVR_TAGS;
  return code;
}

int dvr_core_expected_tag(const dvr_core *model) {
  return model->expected_tag;
}

/* READ */

static dvr_record *lookup(const dvr_core *model, int tag) {
  if (tag < 0 || tag >= DVR_TAGS) {
    return NULL;
  }
  return model->slot[tag];
}

static void refused_response(const dvr_core *model, uint8_t *data,
                             uint8_t *known) {
  memset(data, 0, DVR_MAX_DBYTES);
  memset(known, 0, DVR_MAX_DBYTES);
  memset(known, 1, model->dbytes);
}

int dvr_core_read(dvr_core *model, int tag, int opnd, int group,
                  uint8_t data[DVR_MAX_DBYTES], uint8_t known[DVR_MAX_DBYTES]) {
  dvr_record *record = lookup(model, tag);
  dvr_operand *operand;
  const dvr_record *writer;
  int word;
  char text[160];

  refused_response(model, data, known);
  if (!record) {
    return DVR_ERR_NOTAG;
  }
  if (opnd < 0 || opnd > 3 || !record->operand[opnd].declared ||
      record->operand[opnd].xlane) {
    return DVR_ERR_OPERAND;
  }
  operand = &record->operand[opnd];
  if (!in_span(group, operand->first, operand->last, operand->fields,
               operand->field_groups) ||
      operand->step >= read_count(operand)) {
    return DVR_ERR_RANGE;
  }
  if (group != read_group(operand, operand->step)) {
    return DVR_ERR_ORDER;
  }

  word = operand->reg * model->wpr + group;
  writer = open_writer(model, record, word);
  if (writer) {
    snprintf(text, sizeof(text),
             "tag %d operand %d read v%d group %d before tag %d closed it",
             tag, opnd, word / model->wpr, word % model->wpr, writer->tag);
    report(model, "RAW", text);
  }
  program_value(model, record, word, data, known);
  operand->step++;
  settle(model);
  return DVR_ERR_NONE;
}

/* WRITE */

static int byte_written(const dvr_core *model, const dvr_record *record,
                        int group, int byte, const uint8_t *elem_en) {
  const dvr_destination *dest = &record->dest;
  long position = (long)(group % dest->field_groups) * model->dbytes + byte;

  if (dest->elem0) {
    int element_bytes = dest->eew_bits == 1 ? 1 : dest->eew_bits / 8;
    return group % dest->field_groups == 0 && byte < element_bytes &&
           bit_of(elem_en, 0);
  }
  if (dest->eew_bits == 1) {
    long low_bit = position * 8;
    return bit_of(elem_en, byte) && low_bit + 7 >= record->vstart &&
           low_bit < record->vl;
  } else {
    long element = position / (dest->eew_bits / 8);
    int per_group = model->dlen / dest->eew_bits;
    return element >= record->vstart && element < record->vl &&
           bit_of(elem_en, (int)(element % per_group));
  }
}

int dvr_core_write(dvr_core *model, int tag, int group,
                   const uint8_t data[DVR_MAX_DBYTES],
                   const uint8_t elem_en[DVR_MAX_ENABLE_BYTES], int last,
                   int port) {
  dvr_record *record = lookup(model, tag);
  dvr_destination *dest;
  const dvr_record *other;
  int word;
  int byte;
  char text[160];

  if (!record) {
    return DVR_ERR_NOTAG;
  }
  dest = &record->dest;
  if (record->refused || !dest->declared || (port < 0 && !record->load)) {
    return DVR_ERR_OPERAND;
  }
  if (body_empty(dest->first, dest->last) ||
      !in_span(group, dest->first, dest->last, dest->fields,
               dest->field_groups)) {
    return DVR_ERR_RANGE;
  }
  if (dest->closed[group]) {
    return DVR_ERR_CLOSED;
  }

  /* A load return waits in the transfer buffer, so only write ports */
  word = dest->reg * model->wpr + group;
  if (port >= 0) {
    other = open_writer(model, record, word);
    if (other) {
      snprintf(text, sizeof(text),
               "tag %d wrote v%d group %d on port %d before tag %d closed it",
               tag, word / model->wpr, word % model->wpr, port, other->tag);
      report(model, "WAW", text);
    }
    other = pending_reader(model, record, word);
    if (other) {
      snprintf(text, sizeof(text),
               "tag %d wrote v%d group %d on port %d before tag %d read it",
               tag, word / model->wpr, word % model->wpr, port, other->tag);
      report(model, "WAR", text);
    }
  }

  for (byte = 0; byte < model->dbytes; byte++) {
    if (byte_written(model, record, group, byte, elem_en)) {
      int position = group * model->dbytes + byte;
      dest->state[position] = BYTE_VALUE;
      dest->data[position] = data[byte];
      if (record->spec && !record->committed) {
        dest->saved[group] = 1;
      }
    }
  }
  if (last) {
    dest->closed[group] = 1;
  }
  settle(model);
  return DVR_ERR_NONE;
}

/* The code a write would get now, without taking it. A write waiting in a
   port stage is refused only once the stage can see its error. */
int dvr_core_write_code(const dvr_core *model, int tag, int group) {
  const dvr_record *record = lookup(model, tag);
  const dvr_destination *dest;

  if (!record) {
    return DVR_ERR_NOTAG;
  }
  dest = &record->dest;
  if (record->refused || !dest->declared) {
    return DVR_ERR_OPERAND;
  }
  if (body_empty(dest->first, dest->last) ||
      !in_span(group, dest->first, dest->last, dest->fields,
               dest->field_groups)) {
    return DVR_ERR_RANGE;
  }
  if (dest->closed[group]) {
    return DVR_ERR_CLOSED;
  }
  return DVR_ERR_NONE;
}

/* A write that was in a port stage at a reset may or may not have reached
   its bank, so the bytes it could write become unknown. */
void dvr_core_write_lost(dvr_core *model, int tag, int group,
                         const uint8_t elem_en[DVR_MAX_ENABLE_BYTES]) {
  dvr_record *record = lookup(model, tag);
  dvr_destination *dest;
  int byte;

  if (!record || dvr_core_write_code(model, tag, group) != DVR_ERR_NONE) {
    return;
  }
  dest = &record->dest;
  for (byte = 0; byte < model->dbytes; byte++) {
    int position = group * model->dbytes + byte;
    if (byte_written(model, record, group, byte, elem_en) &&
        dest->state[position] == BYTE_NONE) {
      dest->state[position] = BYTE_UNKNOWN;
    }
  }
}

/* COMMIT AND KILL */

static dvr_record *oldest_uncommitted(const dvr_core *model) {
  dvr_record *record;

  for (record = model->oldest; record; record = record->younger) {
    if (!record->committed) {
      return record;
    }
  }
  return NULL;
}

int dvr_core_commit(dvr_core *model, int tag) {
  dvr_record *record = oldest_uncommitted(model);

  /* A kill of the same tag earlier in the cycle has already removed it */
  if (!record || record->tag != tag) {
    return DVR_ERR_COMMIT;
  }
  record->committed = 1;
  settle(model);
  return DVR_ERR_NONE;
}

/* Element of a byte within its own field */
static int element_of_byte(const dvr_core *model,
                           const dvr_destination *dest, long position) {
  position %= (long)dest->field_groups * model->dbytes;
  if (dest->eew_bits == 1) {
    return (int)(position * 8);
  }
  return (int)(position / (dest->eew_bits / 8));
}

static void roll_back_from(dvr_core *model, dvr_record *record, int index) {
  dvr_destination *dest = &record->dest;
  long position;
  long total = (long)dest->groups * model->dbytes;

  for (position = 0; position < total; position++) {
    if (dest->state[position] != BYTE_NONE &&
        element_of_byte(model, dest, position) >= index) {
      size_t word = (size_t)dest->reg * model->wpr + position / model->dbytes;
      model->restore_pending[word * model->dbytes +
                             position % model->dbytes] = 1;
      dest->state[position] = BYTE_NONE;
    }
  }
}

/* Every instruction younger than an uncommitted tag is speculative or was
   refused, so each one is undone whole. */
int dvr_core_kill(dvr_core *model, int tag, int fault, int index) {
  dvr_record *record = lookup(model, tag);
  dvr_record *younger;
  dvr_record *after;

  if (!record || record->committed || !record->spec) {
    return DVR_ERR_KILL;
  }
  if (fault && record != oldest_uncommitted(model)) {
    return DVR_ERR_KILL;
  }
  if (fault && (index < 0 || index >= record->vl ||
                (record->dest.declared && record->dest.eew_bits == 1 &&
                 index % 8 != 0))) {
    return DVR_ERR_KILL;
  }
  model->kill_this_cycle = 1;

  for (younger = record->younger; younger; younger = after) {
    after = younger->younger;
    roll_back_from(model, younger, 0);
    unlink_record(model, younger);
    free_record(younger);
  }

  if (fault) {
    roll_back_from(model, record, index);
    record->committed = 1;
    record->finished = 1;
  } else {
    roll_back_from(model, record, 0);
    unlink_record(model, record);
    free_record(record);
  }
  model->expected_tag = tag;
  settle(model);
  return DVR_ERR_NONE;
}

/* CROSS-LANE */

static long window_offset(const dvr_operand *operand, int index) {
  return operand->eew_bits == 1 ? index / 8
                                : (long)index * (operand->eew_bits / 8);
}

int dvr_core_window(const dvr_core *model, int tag, int opnd, int index,
                    uint8_t data[DVR_MAX_DBYTES],
                    uint8_t known[DVR_MAX_DBYTES]) {
  const dvr_record *record = lookup(model, tag);
  const dvr_operand *operand;
  uint8_t word_data[DVR_MAX_DBYTES];
  uint8_t word_known[DVR_MAX_DBYTES];
  long offset;
  int group;
  int byte;

  refused_response(model, data, known);
  if (!record) {
    return DVR_ERR_NOTAG;
  }
  if (opnd < 0 || opnd > 3 || !record->operand[opnd].declared) {
    return DVR_ERR_OPERAND;
  }
  operand = &record->operand[opnd];
  offset = window_offset(operand, index);
  if (index < 0 || offset >= operand->span_bytes) {
    return DVR_ERR_RANGE;
  }

  /* Bytes past the register group stay zero and known */
  for (group = (int)(offset / model->dbytes);
       group <= (int)(offset / model->dbytes) + 1; group++) {
    long start = (long)group * model->dbytes;
    if (start >= operand->span_bytes) {
      break;
    }
    program_value(model, record, operand->reg * model->wpr + group, word_data,
                  word_known);
    for (byte = 0; byte < model->dbytes; byte++) {
      long position = start + byte - offset;
      if (start + byte < operand->span_bytes && position >= 0 &&
          position < model->dbytes) {
        data[position] = word_data[byte];
        known[position] = word_known[byte];
      }
    }
  }
  return DVR_ERR_NONE;
}

int dvr_core_xlane(dvr_core *model, int tag, int opnd, int index, int last,
                   uint8_t data[DVR_MAX_DBYTES], uint8_t known[DVR_MAX_DBYTES]) {
  dvr_record *record = lookup(model, tag);
  dvr_operand *operand;
  const dvr_record *writer;
  long offset;
  int group;
  char text[160];

  refused_response(model, data, known);
  if (!record) {
    return DVR_ERR_NOTAG;
  }
  if (opnd < 0 || opnd > 3 || !record->operand[opnd].declared ||
      !record->operand[opnd].xlane) {
    return DVR_ERR_OPERAND;
  }
  operand = &record->operand[opnd];
  offset = window_offset(operand, index);
  if (index < 0 || offset >= operand->span_bytes) {
    return DVR_ERR_RANGE;
  }
  if (operand->released) {
    return DVR_ERR_ORDER;
  }

  /* RAW on the groups of the window that lie in the register group: G, and
     G + 1 when the window does not start on a group boundary */
  for (group = (int)(offset / model->dbytes);
       group <= (int)(offset / model->dbytes) + (offset % model->dbytes != 0);
       group++) {
    int word = operand->reg * model->wpr + group;
    if ((long)group * model->dbytes >= operand->span_bytes) {
      break;
    }
    writer = open_writer(model, record, word);
    if (writer) {
      snprintf(text, sizeof(text),
               "tag %d cross-lane read v%d group %d before tag %d closed it",
               tag, word / model->wpr, word % model->wpr, writer->tag);
      report(model, "RAW", text);
    }
  }
  dvr_core_window(model, tag, opnd, index, data, known);

  if (last) {
    operand->released = 1;
    settle(model);
  }
  return DVR_ERR_NONE;
}

/* READ POINTER */

int dvr_core_next_group(const dvr_core *model, int tag, int opnd) {
  const dvr_record *record = lookup(model, tag);
  const dvr_operand *operand;

  if (!record || opnd < 0 || opnd > 3 || !record->operand[opnd].declared) {
    return -1;
  }
  operand = &record->operand[opnd];
  return operand->step >= read_count(operand)
             ? -1
             : read_group(operand, operand->step);
}

/* STATE */

void dvr_core_peek(const dvr_core *model, int reg_num, int group,
                   uint8_t data[DVR_MAX_DBYTES], uint8_t known[DVR_MAX_DBYTES]) {
  size_t base;

  memset(data, 0, DVR_MAX_DBYTES);
  memset(known, 0, DVR_MAX_DBYTES);
  if (reg_num < 0 || reg_num >= model->config.nregs || group < 0 ||
      group >= model->wpr) {
    return;
  }
  base = ((size_t)reg_num * model->wpr + group) * model->dbytes;
  memcpy(data, model->image + base, model->dbytes);
  memcpy(known, model->known + base, model->dbytes);
}

int dvr_core_body(const dvr_core *model, int tag, int opnd, int *first,
                  int *last) {
  const dvr_record *record = lookup(model, tag);

  if (!record) {
    return DVR_ERR_NOTAG;
  }
  if (opnd == DVR_OPND_DEST) {
    if (!record->dest.declared) {
      return DVR_ERR_OPERAND;
    }
    *first = record->dest.first;
    *last = record->dest.last;
    return DVR_ERR_NONE;
  }
  if (opnd < 0 || opnd > 3 || !record->operand[opnd].declared) {
    return DVR_ERR_OPERAND;
  }
  *first = record->operand[opnd].first;
  *last = record->operand[opnd].last;
  return DVR_ERR_NONE;
}

int dvr_core_in_flight(const dvr_core *model) {
  int count = 0;
  int tag;

  for (tag = 0; tag < DVR_TAGS; tag++) {
    count += model->slot[tag] != NULL;
  }
  return count;
}

int dvr_core_errors(const dvr_core *model) { return model->errors; }

int dvr_core_slot_busy(const dvr_core *model, int tag) {
  return lookup(model, tag) != NULL;
}

/* UNDO LOG */

int dvr_core_undo_sublogs(const dvr_core *model) { return model->nsub; }

int dvr_core_undo_sub_depth(const dvr_core *model) { return model->sub_depth; }

/* Reservations of open speculative tags are the exact body counts, so the
   free entries are what is left of the sub-log once every such tag has
   saved every group. Rolled-back entries count as free at the kill. */
int dvr_core_undo_free(const dvr_core *model, int sub) {
  const dvr_record *record;
  int free_entries = model->sub_depth;

  if (sub < 0 || sub >= model->nsub) {
    return 0;
  }
  for (record = model->oldest; record; record = record->younger) {
    if (record->spec && !record->committed) {
      free_entries -= record->reserve[sub];
    }
  }
  return free_entries;
}

int dvr_core_undo_live(const dvr_core *model) {
  const dvr_record *record;
  int live = 0;
  int group;

  for (record = model->oldest; record; record = record->younger) {
    if (!record->spec || record->committed || !record->dest.saved) {
      continue;
    }
    for (group = 0; group < record->dest.groups; group++) {
      live += record->dest.saved[group];
    }
  }
  return live;
}

int dvr_core_undo_need(const dvr_core *model, int reg, int first, int last) {
  return dvr_core_undo_need_fields(model, reg, first, last, 1, model->ngrp);
}

int dvr_core_undo_need_fields(const dvr_core *model, int reg, int first,
                              int last, int fields, int groups_per_field) {
  int count[DVR_MAX_SUBLOGS];
  int most = 0;
  int index;

  undo_counts(model, reg, first, last, fields, groups_per_field, count);
  for (index = 0; index < model->nsub; index++) {
    if (count[index] > most) {
      most = count[index];
    }
  }
  return most;
}

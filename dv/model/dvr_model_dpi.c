#include <stdio.h>
#include <string.h>

#include "dvr_model.h"
#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

static dvr_core *model;

/* BUS PACKING */

static void unpack_bytes(const svBitVecVal *vector, uint8_t *bytes,
                         int count) {
  int index;

  for (index = 0; index < count; index++) {
    bytes[index] = (uint8_t)(vector[index / 4] >> (8 * (index % 4)));
  }
}

static void pack_bytes(svBitVecVal *vector, const uint8_t *bytes, int count) {
  int index;

  memset(vector, 0, (size_t)count);
  for (index = 0; index < count; index++) {
    vector[index / 4] |= (svBitVecVal)bytes[index] << (8 * (index % 4));
  }
}

static void pack_flags(svBitVecVal *vector, const uint8_t *flags, int count) {
  int index;

  memset(vector, 0, (size_t)count / 8);
  for (index = 0; index < count; index++) {
    if (flags[index]) {
      vector[index / 32] |= (svBitVecVal)1 << (index % 32);
    }
  }
}

static void pack_result(svBitVecVal *data, svBitVecVal *known,
                        const uint8_t *data_bytes, const uint8_t *known_flags) {
  pack_bytes(data, data_bytes, DVR_MAX_DBYTES);
  pack_flags(known, known_flags, DVR_MAX_DBYTES);
}

/* CONFIGURATION */

void dvr_model_init(int vlen, int lanes, int banks, int elen, int nr, int nw,
                    int undo_depth, int nregs) {
  dvr_config config;
  const char *problem;

  config.vlen = vlen;
  config.lanes = lanes;
  config.banks = banks;
  config.elen = elen;
  config.nr = nr;
  config.nw = nw;
  config.undo_depth = undo_depth;
  config.nregs = nregs;

  dvr_core_free(model);
  model = NULL;
  problem = dvr_core_config_error(&config);
  if (problem) {
    fprintf(stderr, "dvr_model: bad configuration, %s\n", problem);
    return;
  }
  model = dvr_core_new(&config);
  if (!model) {
    fprintf(stderr, "dvr_model: out of memory\n");
  }
}

/* RESET AND CLOCK */

void dvr_model_reset(void) {
  if (model) {
    dvr_core_reset(model);
  }
}

void dvr_model_cycle(int kill_ready) {
  if (model) {
    dvr_core_cycle(model, kill_ready);
  }
}

/* ISSUE */

int dvr_model_issue(int tag, int spec, int vsew, int vlmul, int vill, int vl,
                    int vstart, int vm, int src_en, int src_reg0, int src_reg1,
                    int src_reg2, int src_eew0, int src_eew1, int src_eew2,
                    int src_xlane, int src_elem0, int vd_en, int vd_reg,
                    int vd_eew, int vd_elem0, int nf, int ld) {
  dvr_issue_request request;

  if (!model) {
    return DVR_NOT_READY;
  }
  request.tag = tag;
  request.spec = spec;
  request.vsew = vsew;
  request.vlmul = vlmul;
  request.vill = vill;
  request.vl = vl;
  request.vstart = vstart;
  request.vm = vm;
  request.src_en = src_en;
  request.src_reg[0] = src_reg0;
  request.src_reg[1] = src_reg1;
  request.src_reg[2] = src_reg2;
  request.src_eew[0] = src_eew0;
  request.src_eew[1] = src_eew1;
  request.src_eew[2] = src_eew2;
  request.src_xlane = src_xlane;
  request.src_elem0 = src_elem0;
  request.vd_en = vd_en;
  request.vd_reg = vd_reg;
  request.vd_eew = vd_eew;
  request.vd_elem0 = vd_elem0;
  request.nf = nf;
  request.ld = ld;
  return dvr_core_issue(model, &request);
}

int dvr_model_expected_tag(void) {
  return model ? dvr_core_expected_tag(model) : DVR_NOT_READY;
}

/* READ AND WRITE */

int dvr_model_read(int tag, int opnd, int group, svBitVecVal *data,
                   svBitVecVal *known) {
  uint8_t data_bytes[DVR_MAX_DBYTES];
  uint8_t known_flags[DVR_MAX_DBYTES];
  int code;

  if (!model) {
    memset(data_bytes, 0, sizeof(data_bytes));
    memset(known_flags, 0, sizeof(known_flags));
    pack_result(data, known, data_bytes, known_flags);
    return DVR_NOT_READY;
  }
  code = dvr_core_read(model, tag, opnd, group, data_bytes, known_flags);
  pack_result(data, known, data_bytes, known_flags);
  return code;
}

int dvr_model_write(int tag, int group, const svBitVecVal *data,
                    const svBitVecVal *elem_en, int last, int port) {
  uint8_t data_bytes[DVR_MAX_DBYTES];
  uint8_t enable_bytes[DVR_MAX_ENABLE_BYTES];

  if (!model) {
    return DVR_NOT_READY;
  }
  unpack_bytes(data, data_bytes, DVR_MAX_DBYTES);
  unpack_bytes(elem_en, enable_bytes, DVR_MAX_ENABLE_BYTES);
  return dvr_core_write(model, tag, group, data_bytes, enable_bytes, last,
                        port);
}

int dvr_model_write_code(int tag, int group) {
  return model ? dvr_core_write_code(model, tag, group) : DVR_NOT_READY;
}

void dvr_model_write_lost(int tag, int group, const svBitVecVal *elem_en) {
  uint8_t enable_bytes[DVR_MAX_ENABLE_BYTES];

  if (!model) {
    return;
  }
  unpack_bytes(elem_en, enable_bytes, DVR_MAX_ENABLE_BYTES);
  dvr_core_write_lost(model, tag, group, enable_bytes);
}

int dvr_model_next_group(int tag, int opnd) {
  return model ? dvr_core_next_group(model, tag, opnd) : DVR_NOT_READY;
}

/* COMMIT AND KILL */

int dvr_model_commit(int tag) {
  return model ? dvr_core_commit(model, tag) : DVR_NOT_READY;
}

int dvr_model_kill(int tag, int fault, int index) {
  return model ? dvr_core_kill(model, tag, fault, index) : DVR_NOT_READY;
}

/* CROSS-LANE */

int dvr_model_xlane(int tag, int opnd, int index, int last, svBitVecVal *data,
                    svBitVecVal *known) {
  uint8_t data_bytes[DVR_MAX_DBYTES];
  uint8_t known_flags[DVR_MAX_DBYTES];
  int code;

  if (!model) {
    memset(data_bytes, 0, sizeof(data_bytes));
    memset(known_flags, 0, sizeof(known_flags));
    pack_result(data, known, data_bytes, known_flags);
    return DVR_NOT_READY;
  }
  code = dvr_core_xlane(model, tag, opnd, index, last, data_bytes,
                        known_flags);
  pack_result(data, known, data_bytes, known_flags);
  return code;
}

/* STATE */

void dvr_model_peek(int reg_num, int group, svBitVecVal *data,
                    svBitVecVal *known) {
  uint8_t data_bytes[DVR_MAX_DBYTES];
  uint8_t known_flags[DVR_MAX_DBYTES];

  memset(data_bytes, 0, sizeof(data_bytes));
  memset(known_flags, 0, sizeof(known_flags));
  if (model) {
    dvr_core_peek(model, reg_num, group, data_bytes, known_flags);
  }
  pack_result(data, known, data_bytes, known_flags);
}

int dvr_model_in_flight(void) {
  return model ? dvr_core_in_flight(model) : DVR_NOT_READY;
}

/* A missing model counts as an error so that a final check fails */
int dvr_model_errors(void) { return model ? dvr_core_errors(model) : 1; }

int dvr_model_slot_busy(int tag) {
  return model ? dvr_core_slot_busy(model, tag) : DVR_NOT_READY;
}

/* UNDO LOG */

int dvr_model_undo_free(int sub) {
  return model ? dvr_core_undo_free(model, sub) : DVR_NOT_READY;
}

int dvr_model_undo_live(void) {
  return model ? dvr_core_undo_live(model) : DVR_NOT_READY;
}

#ifdef __cplusplus
}
#endif

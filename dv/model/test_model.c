#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "dvr_model.h"

static int checks;
static int failures;

static void check(int condition, int line, const char *format, ...) {
  va_list args;

  checks++;
  if (condition) {
    return;
  }
  failures++;
  fprintf(stderr, "FAIL line %d: ", line);
  va_start(args, format);
  vfprintf(stderr, format, args);
  va_end(args);
  fputc('\n', stderr);
}

static void check_code(int got, int want, int line) {
  check(got == want, line, "code %d, expected %d", got, want);
}

#define CHECK(condition, ...) check((condition), __LINE__, __VA_ARGS__)
#define CHECK_CODE(got, want) check_code((got), (want), __LINE__)

/* CONFIGURATIONS */

static const dvr_config config_small = {256, 2, 4, 64, 5, 2, 32, 32};
static const dvr_config config_large = {4096, 8, 8, 64, 8, 4, 128, 32};
static const dvr_config config_lane1 = {128, 1, 2, 64, 4, 2, 16, 32};
static const dvr_config config_elen32 = {512, 4, 4, 32, 3, 1, 16, 32};
static const dvr_config config_formal = {256, 2, 4, 64, 5, 2, 32, 4};
static const dvr_config config_undo = {8192, 1, 2, 64, 3, 1, 8, 32};

static dvr_core *make(const dvr_config *config) {
  dvr_core *model = dvr_core_new(config);

  if (!model) {
    fprintf(stderr, "FAIL cannot build the model\n");
    exit(1);
  }
  dvr_core_set_log(model, NULL);
  return model;
}

/* REQUEST BUILDERS */

static dvr_issue_request plain(const dvr_core *model, int vsew, int vlmul,
                               int vl) {
  dvr_issue_request request;

  memset(&request, 0, sizeof(request));
  request.tag = dvr_core_expected_tag(model);
  request.spec = 1;
  request.vsew = vsew;
  request.vlmul = vlmul;
  request.vl = vl;
  request.vm = 1;
  return request;
}

static void add_source(dvr_issue_request *request, int opnd, int reg,
                       int eew) {
  request->src_en |= 1 << opnd;
  request->src_reg[opnd] = reg;
  request->src_eew[opnd] = eew;
}

static void add_dest(dvr_issue_request *request, int reg, int eew) {
  request->vd_en = 1;
  request->ld = 1;
  request->vd_reg = reg;
  request->vd_eew = eew;
}

static int issue(dvr_core *model, const dvr_issue_request *request) {
  int code = dvr_core_issue(model, request);

  CHECK(code == 0, "issue of tag %d refused with %d", request->tag, code);
  return request->tag;
}

/* DATA HELPERS */

static uint8_t pattern(int word, int byte) {
  return (uint8_t)(word * 29 + byte * 7 + 3);
}

static void all_enables(uint8_t *enables) {
  memset(enables, 0xff, DVR_MAX_ENABLE_BYTES);
}

static void fill(uint8_t *data, int base) {
  int byte;

  for (byte = 0; byte < DVR_MAX_DBYTES; byte++) {
    data[byte] = (uint8_t)(base + byte);
  }
}

static int write_fill(dvr_core *model, int tag, int group, int base, int last,
                      int port) {
  uint8_t data[DVR_MAX_DBYTES];
  uint8_t enables[DVR_MAX_ENABLE_BYTES];

  fill(data, base);
  all_enables(enables);
  return dvr_core_write(model, tag, group, data, enables, last, port);
}

/* Non-speculative whole-group write of the pattern, committed at once */
static void seed(dvr_core *model, int reg, int lmul_log) {
  int vlen = dvr_core_wpr(model) * dvr_core_dlen(model);
  dvr_issue_request request = plain(model, 0, lmul_log, (vlen / 8) << lmul_log);
  uint8_t data[DVR_MAX_DBYTES];
  uint8_t enables[DVR_MAX_ENABLE_BYTES];
  int groups = dvr_core_wpr(model) << lmul_log;
  int group;
  int byte;
  int tag;

  request.spec = 0;
  add_dest(&request, reg, 0);
  tag = issue(model, &request);
  all_enables(enables);
  for (group = 0; group < groups; group++) {
    int word = reg * dvr_core_wpr(model) + group;
    for (byte = 0; byte < DVR_MAX_DBYTES; byte++) {
      data[byte] = pattern(word, byte);
    }
    CHECK_CODE(dvr_core_write(model, tag, group, data, enables, 1, 0), 0);
  }
  CHECK_CODE(dvr_core_commit(model, tag), 0);
}

/* Compare one byte of a peek with the pattern or a literal */
static void expect_peek(dvr_core *model, int reg, int group, int byte,
                        int value, int known, int line) {
  uint8_t data[DVR_MAX_DBYTES];
  uint8_t flags[DVR_MAX_DBYTES];

  dvr_core_peek(model, reg, group, data, flags);
  check(flags[byte] == known, line, "v%d group %d byte %d known %d", reg,
        group, byte, flags[byte]);
  if (known) {
    check(data[byte] == value, line, "v%d group %d byte %d is %02x not %02x",
          reg, group, byte, data[byte], value);
  }
}

static int seeded(dvr_core *model, int reg, int group, int byte) {
  return pattern(reg * dvr_core_wpr(model) + group, byte);
}

/* CONFIGURATION RULES */

static void test_config(void) {
  dvr_config config = config_small;

  CHECK(dvr_core_config_error(&config_small) == NULL, "small rejected");
  CHECK(dvr_core_config_error(&config_large) == NULL, "large rejected");
  CHECK(dvr_core_config_error(&config_lane1) == NULL, "lane1 rejected");
  CHECK(dvr_core_config_error(&config_elen32) == NULL, "elen32 rejected");
  CHECK(dvr_core_config_error(&config_undo) == NULL, "undo build rejected");
  config.vlen = 96;
  CHECK(dvr_core_config_error(&config) != NULL, "VLEN 96 accepted");
  config = config_small;
  config.lanes = 8;
  CHECK(dvr_core_config_error(&config) != NULL, "VLEN below 64 x LANES");
  config = config_small;
  config.banks = 1;
  CHECK(dvr_core_config_error(&config) != NULL, "one bank accepted");
  config = config_small;
  config.banks = 32;
  CHECK(dvr_core_config_error(&config) != NULL, "32 banks accepted");
  config = config_small;
  config.undo_depth = 12;
  CHECK(dvr_core_config_error(&config) != NULL, "UNDO_DEPTH 12 accepted");
  config = config_small;
  config.elen = 16;
  CHECK(dvr_core_config_error(&config) != NULL, "ELEN 16 accepted");
}

/* BODY RANGES */

static void expect_body(dvr_core *model, dvr_issue_request *request, int opnd,
                        int first, int last, int line) {
  int got_first = -9;
  int got_last = -9;
  int tag;
  int code;

  request->tag = dvr_core_expected_tag(model);
  tag = request->tag;
  code = dvr_core_issue(model, request);
  check(code == 0, line, "issue refused with %d", code);
  code = dvr_core_body(model, tag, opnd, &got_first, &got_last);
  check(code == 0, line, "body query refused with %d", code);
  if (last < first) {
    check(got_last < got_first, line, "body [%d, %d] is not empty", got_first,
          got_last);
  } else {
    check(got_first == first && got_last == last, line,
          "body [%d, %d], expected [%d, %d]", got_first, got_last, first,
          last);
  }
  CHECK_CODE(dvr_core_kill(model, tag, 0, 0), 0);
}

static void test_body(void) {
  dvr_core *model = make(&config_small);
  dvr_issue_request request;

  /* small build, DLEN 128 */
  request = plain(model, 0, 0, 32);
  add_source(&request, 1, 4, 0);
  expect_body(model, &request, 1, 0, 1, __LINE__);

  request = plain(model, 0, 0, 20);
  request.vstart = 17;
  add_source(&request, 1, 4, 0);
  expect_body(model, &request, 1, 1, 1, __LINE__);

  request = plain(model, 0, 0, 32);
  request.vstart = 9;
  add_source(&request, 1, 2, 1);
  expect_body(model, &request, 1, 1, 3, __LINE__);

  request = plain(model, 0, 3, 256);
  add_dest(&request, 8, 0);
  expect_body(model, &request, DVR_OPND_DEST, 0, 15, __LINE__);

  request = plain(model, 0, 5, 4);
  add_source(&request, 0, 3, 0);
  expect_body(model, &request, 0, 0, 0, __LINE__);

  request = plain(model, 0, 3, 256);
  request.vstart = 130;
  request.vm = 0;
  expect_body(model, &request, DVR_OPND_MASK, 1, 1, __LINE__);

  request = plain(model, 0, 0, 0);
  add_source(&request, 1, 4, 0);
  expect_body(model, &request, 1, 0, -1, __LINE__);

  request = plain(model, 0, 0, 5);
  request.vstart = 5;
  add_dest(&request, 4, 0);
  expect_body(model, &request, DVR_OPND_DEST, 0, -1, __LINE__);

  request = plain(model, 3, 3, 32);
  add_dest(&request, 16, 3);
  expect_body(model, &request, DVR_OPND_DEST, 0, 15, __LINE__);

  request = plain(model, 0, 3, 200);
  add_dest(&request, 3, DVR_EEW_1);
  expect_body(model, &request, DVR_OPND_DEST, 0, 1, __LINE__);

  /* element-0 operands */
  request = plain(model, 3, 0, 0);
  add_source(&request, 1, 7, 3);
  request.src_elem0 = 2;
  expect_body(model, &request, 1, 0, 0, __LINE__);

  request = plain(model, 2, 0, 5);
  request.vstart = 1;
  add_dest(&request, 7, 2);
  request.vd_elem0 = 1;
  expect_body(model, &request, DVR_OPND_DEST, 0, 0, __LINE__);

  request = plain(model, 2, 0, 5);
  request.vstart = 5;
  add_dest(&request, 7, 2);
  request.vd_elem0 = 1;
  expect_body(model, &request, DVR_OPND_DEST, 0, -1, __LINE__);

  request = plain(model, 2, 0, 0);
  add_dest(&request, 7, 2);
  request.vd_elem0 = 1;
  expect_body(model, &request, DVR_OPND_DEST, 0, -1, __LINE__);

  request = plain(model, 2, 0, 3);
  add_dest(&request, 7, 2);
  request.vd_elem0 = 1;
  expect_body(model, &request, DVR_OPND_DEST, 0, 0, __LINE__);
  dvr_core_free(model);

  /* large build, DLEN 512 */
  model = make(&config_large);
  request = plain(model, 3, 3, 512);
  add_dest(&request, 8, 3);
  expect_body(model, &request, DVR_OPND_DEST, 0, 63, __LINE__);

  request = plain(model, 3, 0, 9);
  request.vstart = 8;
  add_source(&request, 0, 1, 3);
  expect_body(model, &request, 0, 1, 1, __LINE__);

  request = plain(model, 0, 0, 512);
  add_source(&request, 2, 1, 0);
  expect_body(model, &request, 2, 0, 7, __LINE__);
  dvr_core_free(model);

  /* one lane, DLEN 64 */
  model = make(&config_lane1);
  request = plain(model, 0, 3, 128);
  request.vm = 0;
  expect_body(model, &request, DVR_OPND_MASK, 0, 1, __LINE__);

  request = plain(model, 1, 7, 4);
  add_source(&request, 1, 5, 1);
  expect_body(model, &request, 1, 0, 0, __LINE__);

  request = plain(model, 1, 7, 4);
  add_dest(&request, 6, 2);
  expect_body(model, &request, DVR_OPND_DEST, 0, 1, __LINE__);
  dvr_core_free(model);
}

/* BYTE ENABLES */

static void test_enables(void) {
  dvr_core *model = make(&config_small);
  dvr_issue_request request;
  uint8_t data[DVR_MAX_DBYTES];
  uint8_t enables[DVR_MAX_ENABLE_BYTES];
  uint8_t flags[DVR_MAX_DBYTES];
  int tag;
  int byte;

  seed(model, 4, 2);

  /* EEW 16, masked element 5, vstart 3, tail from 13 */
  request = plain(model, 1, 0, 13);
  request.vstart = 3;
  add_dest(&request, 4, 1);
  tag = issue(model, &request);
  fill(data, 0xa0);
  memset(enables, 0, sizeof(enables));
  enables[0] = 0xdf;
  CHECK_CODE(dvr_core_write(model, tag, 0, data, enables, 1, 0), 0);
  CHECK_CODE(write_fill(model, tag, 1, 0xb0, 1, 1), 0);
  CHECK_CODE(dvr_core_commit(model, tag), 0);
  for (byte = 0; byte < 16; byte++) {
    int written = (byte >= 6 && byte <= 9) || byte >= 12;
    expect_peek(model, 4, 0, byte,
                written ? 0xa0 + byte : seeded(model, 4, 0, byte), 1,
                __LINE__);
    expect_peek(model, 4, 1, byte,
                byte < 10 ? 0xb0 + byte : seeded(model, 4, 1, byte), 1,
                __LINE__);
  }

  /* EEW 1, vstart 10, vl 20 writes bytes 1 and 2 whole */
  request = plain(model, 0, 0, 20);
  request.vstart = 10;
  add_dest(&request, 5, DVR_EEW_1);
  tag = issue(model, &request);
  CHECK_CODE(write_fill(model, tag, 1, 0xc0, 1, 0), DVR_ERR_RANGE);
  CHECK_CODE(write_fill(model, tag, 0, 0xc0, 1, 0), 0);
  CHECK_CODE(dvr_core_commit(model, tag), 0);
  for (byte = 0; byte < 16; byte++) {
    int written = byte == 1 || byte == 2;
    expect_peek(model, 5, 0, byte,
                written ? 0xc0 + byte : seeded(model, 5, 0, byte), 1,
                __LINE__);
  }

  /* EEW 1, only enable bit 2 of the body bytes */
  request = plain(model, 0, 0, 20);
  request.vstart = 10;
  add_dest(&request, 5, DVR_EEW_1);
  tag = issue(model, &request);
  fill(data, 0x10);
  memset(enables, 0, sizeof(enables));
  enables[0] = 0x05;
  CHECK_CODE(dvr_core_write(model, tag, 0, data, enables, 1, 0), 0);
  CHECK_CODE(dvr_core_commit(model, tag), 0);
  expect_peek(model, 5, 0, 0, seeded(model, 5, 0, 0), 1, __LINE__);
  expect_peek(model, 5, 0, 1, 0xc1, 1, __LINE__);
  expect_peek(model, 5, 0, 2, 0x12, 1, __LINE__);

  /* element-0 destination, EEW 32 */
  request = plain(model, 2, 0, 5);
  add_dest(&request, 6, 2);
  request.vd_elem0 = 1;
  tag = issue(model, &request);
  CHECK_CODE(write_fill(model, tag, 0, 0xe0, 0, 0), 0);
  CHECK_CODE(write_fill(model, tag, 1, 0xd0, 1, 0), DVR_ERR_RANGE);
  fill(data, 0xd0);
  memset(enables, 0, sizeof(enables));
  enables[0] = 0xfe;
  CHECK_CODE(dvr_core_write(model, tag, 0, data, enables, 1, 0), 0);
  CHECK_CODE(write_fill(model, tag, 0, 0xf0, 1, 0), DVR_ERR_CLOSED);
  CHECK_CODE(dvr_core_commit(model, tag), 0);
  CHECK(dvr_core_in_flight(model) == 0, "element-0 writer still in flight");
  for (byte = 0; byte < 16; byte++) {
    expect_peek(model, 6, 0, byte,
                byte < 4 ? 0xe0 + byte : seeded(model, 6, 0, byte), 1,
                __LINE__);
  }

  /* element-0 destination with an empty body is complete at issue */
  request = plain(model, 2, 0, 5);
  request.vstart = 6;
  add_dest(&request, 6, 2);
  request.vd_elem0 = 1;
  tag = issue(model, &request);
  CHECK_CODE(write_fill(model, tag, 0, 0x70, 1, 0), DVR_ERR_RANGE);
  CHECK_CODE(dvr_core_commit(model, tag), 0);
  CHECK(dvr_core_in_flight(model) == 0, "empty writer still in flight");

  /* element-0 source with vl 0 reads group 0 once */
  request = plain(model, 3, 0, 0);
  add_source(&request, 1, 6, 3);
  request.src_elem0 = 2;
  tag = issue(model, &request);
  CHECK_CODE(dvr_core_read(model, tag, 1, 0, data, flags), 0);
  CHECK(data[0] == 0xe0 && data[4] == seeded(model, 6, 0, 4) && flags[15],
        "element-0 source value");
  CHECK_CODE(dvr_core_read(model, tag, 1, 0, data, flags), DVR_ERR_RANGE);
  CHECK_CODE(dvr_core_commit(model, tag), 0);
  CHECK(dvr_core_errors(model) == 0, "unexpected ordering errors");
  dvr_core_free(model);

  /* large build, EEW 64, enable bits index elements within the group */
  model = make(&config_large);
  seed(model, 2, 0);
  request = plain(model, 3, 0, 11);
  request.vstart = 5;
  add_dest(&request, 2, 3);
  tag = issue(model, &request);
  CHECK_CODE(write_fill(model, tag, 0, 0x20, 1, 0), 0);
  fill(data, 0x80);
  memset(enables, 0, sizeof(enables));
  enables[0] = 0x05;
  CHECK_CODE(dvr_core_write(model, tag, 1, data, enables, 1, 3), 0);
  CHECK_CODE(write_fill(model, tag, 2, 0x20, 1, 0), DVR_ERR_RANGE);
  CHECK_CODE(dvr_core_commit(model, tag), 0);
  for (byte = 0; byte < 64; byte++) {
    int low = byte >= 40;
    int high = byte < 8 || (byte >= 16 && byte < 24);
    expect_peek(model, 2, 0, byte,
                low ? 0x20 + byte : seeded(model, 2, 0, byte), 1, __LINE__);
    expect_peek(model, 2, 1, byte,
                high ? 0x80 + byte : seeded(model, 2, 1, byte), 1, __LINE__);
  }
  dvr_core_free(model);
}

/* ISSUE CHECKS */

/* Closes every body group of the destination with no element enabled */
static int close_destination(dvr_core *model, int tag) {
  uint8_t data[DVR_MAX_DBYTES];
  uint8_t enables[DVR_MAX_ENABLE_BYTES];
  int first;
  int last;
  int group;
  int code;

  memset(data, 0, sizeof(data));
  memset(enables, 0, sizeof(enables));
  if (dvr_core_body(model, tag, DVR_OPND_DEST, &first, &last) == 0) {
    for (group = first; group <= last; group++) {
      code = dvr_core_write(model, tag, group, data, enables, 1, 0);
      if (code != 0) {
        return code;
      }
    }
  }
  return dvr_core_commit(model, tag);
}

static void refuse(dvr_core *model, dvr_issue_request *request, int code,
                   int line) {
  int expected = dvr_core_expected_tag(model);
  int got = dvr_core_issue(model, request);

  check(got == code, line, "issue returned %d, expected %d", got, code);
  check(dvr_core_expected_tag(model) == (expected + 1) % DVR_TAGS, line,
        "expected tag not consumed");
  /* accepted ones may have operands to read, so they are killed */
  if (code == 0 && !request->spec) {
    got = dvr_core_kill(model, expected, 0, 0);
    check(got == DVR_ERR_KILL, line, "kill of a non-speculative tag gave %d",
          got);
    got = close_destination(model, expected);
  } else {
    got = code ? dvr_core_commit(model, expected)
               : dvr_core_kill(model, expected, 0, 0);
  }
  check(got == 0, line, "retire of the issued tag returned %d", got);
  check(dvr_core_in_flight(model) == 0, line, "issued tag not retired");
}

static void test_issue(void) {
  dvr_core *model = make(&config_small);
  dvr_issue_request request;
  int tag;
  int index;

  /* vtype */
  request = plain(model, 0, 0, 1);
  request.vill = 1;
  refuse(model, &request, DVR_ERR_VILL, __LINE__);
  request = plain(model, 4, 0, 1);
  refuse(model, &request, DVR_ERR_VILL, __LINE__);
  request = plain(model, 0, 4, 1);
  refuse(model, &request, DVR_ERR_VILL, __LINE__);
  request = plain(model, 0, 1, 999);
  request.vill = 1;
  request.tag = (request.tag + 3) % DVR_TAGS;
  add_dest(&request, 3, 0);
  refuse(model, &request, DVR_ERR_VILL, __LINE__);

  /* reserved EEW codes */
  request = plain(model, 0, 0, 1);
  add_dest(&request, 1, 5);
  refuse(model, &request, DVR_ERR_SEW, __LINE__);
  request = plain(model, 0, 0, 1);
  add_source(&request, 2, 1, 7);
  refuse(model, &request, DVR_ERR_SEW, __LINE__);
  request = plain(model, 0, 0, 1);
  request.src_eew[0] = 7;
  refuse(model, &request, DVR_ERR_NONE, __LINE__);

  /* EMUL */
  request = plain(model, 0, 3, 1);
  add_source(&request, 0, 0, 1);
  refuse(model, &request, DVR_ERR_EMUL, __LINE__);
  request = plain(model, 3, 5, 0);
  add_source(&request, 1, 0, 0);
  refuse(model, &request, DVR_ERR_EMUL, __LINE__);
  request = plain(model, 0, 3, 1);
  add_source(&request, 1, 3, 3);
  request.src_elem0 = 2;
  refuse(model, &request, DVR_ERR_NONE, __LINE__);
  request = plain(model, 0, 3, 1);
  add_dest(&request, 5, DVR_EEW_1);
  refuse(model, &request, DVR_ERR_NONE, __LINE__);
  request = plain(model, 0, 3, 1);
  add_source(&request, 0, 0, 1);
  add_source(&request, 1, 0, 5);
  refuse(model, &request, DVR_ERR_SEW, __LINE__);

  /* alignment */
  request = plain(model, 0, 1, 1);
  add_dest(&request, 3, 0);
  refuse(model, &request, DVR_ERR_ALIGN, __LINE__);
  request = plain(model, 0, 2, 1);
  add_source(&request, 1, 8, 1);
  refuse(model, &request, DVR_ERR_NONE, __LINE__);
  request = plain(model, 0, 2, 1);
  add_source(&request, 1, 12, 1);
  refuse(model, &request, DVR_ERR_ALIGN, __LINE__);
  request = plain(model, 0, 1, 1);
  add_source(&request, 2, 3, 0);
  request.src_elem0 = 4;
  refuse(model, &request, DVR_ERR_NONE, __LINE__);
  request = plain(model, 0, 3, 1);
  add_source(&request, 0, 0, 1);
  add_dest(&request, 3, 0);
  refuse(model, &request, DVR_ERR_EMUL, __LINE__);

  /* vl */
  request = plain(model, 2, 0, 9);
  refuse(model, &request, DVR_ERR_VL, __LINE__);
  request = plain(model, 2, 0, 8);
  refuse(model, &request, DVR_ERR_NONE, __LINE__);
  request = plain(model, 0, 7, 17);
  refuse(model, &request, DVR_ERR_VL, __LINE__);
  request = plain(model, 0, 7, 16);
  refuse(model, &request, DVR_ERR_NONE, __LINE__);
  request = plain(model, 0, 1, 65);
  add_dest(&request, 1, 0);
  refuse(model, &request, DVR_ERR_ALIGN, __LINE__);

  /* tag */
  request = plain(model, 0, 0, 1);
  request.tag = (request.tag + 1) % DVR_TAGS;
  refuse(model, &request, DVR_ERR_TAG, __LINE__);
  request = plain(model, 2, 0, 9);
  request.tag = (request.tag + 1) % DVR_TAGS;
  refuse(model, &request, DVR_ERR_VL, __LINE__);

  /* non-speculative issue behind an uncommitted one */
  request = plain(model, 0, 0, 1);
  tag = issue(model, &request);
  request = plain(model, 0, 0, 1);
  request.spec = 0;
  CHECK_CODE(dvr_core_issue(model, &request), DVR_ERR_NONSPEC);
  request = plain(model, 0, 0, 1);
  request.spec = 0;
  request.tag = (request.tag + 5) % DVR_TAGS;
  CHECK_CODE(dvr_core_issue(model, &request), DVR_ERR_TAG);
  CHECK_CODE(dvr_core_commit(model, tag), 0);
  request = plain(model, 0, 0, 1);
  request.spec = 0;
  CHECK_CODE(dvr_core_issue(model, &request), DVR_ERR_NONSPEC);
  CHECK_CODE(dvr_core_commit(model, (tag + 1) % DVR_TAGS), 0);
  CHECK_CODE(dvr_core_commit(model, (tag + 2) % DVR_TAGS), 0);
  CHECK_CODE(dvr_core_commit(model, (tag + 3) % DVR_TAGS), 0);
  request = plain(model, 0, 0, 1);
  request.spec = 0;
  refuse(model, &request, DVR_ERR_NONE, __LINE__);

  /* a refused instruction holds its slot and declares nothing */
  request = plain(model, 0, 0, 1);
  request.vill = 1;
  add_source(&request, 1, 4, 0);
  add_dest(&request, 4, 0);
  tag = request.tag;
  CHECK_CODE(dvr_core_issue(model, &request), DVR_ERR_VILL);
  CHECK(dvr_core_in_flight(model) == 1, "refused tag not in flight");
  {
    uint8_t data[DVR_MAX_DBYTES];
    uint8_t flags[DVR_MAX_DBYTES];
    CHECK_CODE(dvr_core_read(model, tag, 1, 0, data, flags), DVR_ERR_OPERAND);
  }
  CHECK_CODE(write_fill(model, tag, 0, 0, 1, 0), DVR_ERR_OPERAND);
  CHECK_CODE(dvr_core_kill(model, tag, 0, 0), 0);
  CHECK(dvr_core_expected_tag(model) == tag, "kill did not rewind the tag");

  /* slot of the expected tag still held */
  for (index = 0; index < DVR_TAGS; index++) {
    request = plain(model, 0, 0, 1);
    issue(model, &request);
  }
  CHECK(dvr_core_in_flight(model) == 8, "eight tags not in flight");
  request = plain(model, 0, 0, 1);
  CHECK_CODE(dvr_core_issue(model, &request), DVR_SLOT_BUSY);
  CHECK(dvr_core_expected_tag(model) == tag, "busy issue consumed the tag");
  CHECK_CODE(dvr_core_commit(model, tag), 0);
  CHECK(dvr_core_in_flight(model) == 7, "committed empty tag not retired");
  request = plain(model, 0, 0, 1);
  CHECK_CODE(dvr_core_issue(model, &request), 0);
  dvr_core_free(model);

  /* ELEN 32 */
  model = make(&config_elen32);
  request = plain(model, 3, 0, 1);
  refuse(model, &request, DVR_ERR_SEW, __LINE__);
  request = plain(model, 2, 0, 1);
  add_source(&request, 1, 2, 3);
  refuse(model, &request, DVR_ERR_SEW, __LINE__);
  request = plain(model, 2, 0, 1);
  request.src_eew[1] = 3;
  refuse(model, &request, DVR_ERR_NONE, __LINE__);
  request = plain(model, 2, 0, 1);
  add_dest(&request, 0, 3);
  request.vd_elem0 = 1;
  refuse(model, &request, DVR_ERR_SEW, __LINE__);
  dvr_core_free(model);

  /* four registers */
  model = make(&config_formal);
  request = plain(model, 0, 3, 1);
  add_dest(&request, 0, 0);
  refuse(model, &request, DVR_ERR_ALIGN, __LINE__);
  request = plain(model, 0, 2, 1);
  add_dest(&request, 0, 0);
  refuse(model, &request, DVR_ERR_NONE, __LINE__);
  dvr_core_free(model);

  /* undo sub-logs of four entries, two banks, 128 groups per register */
  model = make(&config_undo);
  request = plain(model, 0, 0, 64);
  add_dest(&request, 0, 0);
  refuse(model, &request, DVR_ERR_NONE, __LINE__);
  request = plain(model, 0, 0, 72);
  add_dest(&request, 0, 0);
  refuse(model, &request, DVR_ERR_UNDO, __LINE__);
  request = plain(model, 0, 0, 72);
  add_dest(&request, 1, 0);
  refuse(model, &request, DVR_ERR_UNDO, __LINE__);
  request = plain(model, 0, 0, 72);
  request.vstart = 8;
  add_dest(&request, 0, 0);
  refuse(model, &request, DVR_ERR_NONE, __LINE__);
  request = plain(model, 0, 0, 72);
  request.spec = 0;
  add_dest(&request, 0, 0);
  refuse(model, &request, DVR_ERR_NONE, __LINE__);
  request = plain(model, 0, 0, 72);
  request.tag = (request.tag + 2) % DVR_TAGS;
  add_dest(&request, 0, 0);
  refuse(model, &request, DVR_ERR_TAG, __LINE__);
  dvr_core_free(model);
}

/* PROTOCOL ERRORS */

static void test_protocol(void) {
  dvr_core *model = make(&config_small);
  dvr_issue_request request;
  uint8_t data[DVR_MAX_DBYTES];
  uint8_t flags[DVR_MAX_DBYTES];
  int reader;
  int writer;
  int cross;
  int byte;

  seed(model, 4, 1);

  /* read rows */
  CHECK_CODE(dvr_core_read(model, 5, 0, 0, data, flags), DVR_ERR_NOTAG);
  for (byte = 0; byte < 16; byte++) {
    CHECK(data[byte] == 0 && flags[byte] == 1, "refused read data");
  }
  CHECK_CODE(dvr_core_read(model, 5, 9, 99, data, flags), DVR_ERR_NOTAG);

  request = plain(model, 0, 1, 64);
  request.vstart = 16;
  add_source(&request, 1, 4, 0);
  add_source(&request, 2, 4, 0);
  request.src_xlane = 4;
  reader = issue(model, &request);
  CHECK_CODE(dvr_core_read(model, reader, 0, 1, data, flags),
             DVR_ERR_OPERAND);
  CHECK_CODE(dvr_core_read(model, reader, 2, 1, data, flags),
             DVR_ERR_OPERAND);
  CHECK_CODE(dvr_core_read(model, reader, DVR_OPND_MASK, 1, data, flags),
             DVR_ERR_OPERAND);
  CHECK_CODE(dvr_core_read(model, reader, 4, 1, data, flags),
             DVR_ERR_OPERAND);
  CHECK_CODE(dvr_core_read(model, reader, 0, 99, data, flags),
             DVR_ERR_OPERAND);
  CHECK_CODE(dvr_core_read(model, reader, 1, 0, data, flags), DVR_ERR_RANGE);
  CHECK_CODE(dvr_core_read(model, reader, 1, 4, data, flags), DVR_ERR_RANGE);
  CHECK_CODE(dvr_core_read(model, reader, 1, 2, data, flags), DVR_ERR_ORDER);
  CHECK_CODE(dvr_core_read(model, reader, 1, 1, data, flags), 0);
  CHECK(data[3] == seeded(model, 4, 1, 3) && flags[3], "read value");
  CHECK_CODE(dvr_core_read(model, reader, 1, 1, data, flags), DVR_ERR_ORDER);
  CHECK_CODE(dvr_core_read(model, reader, 1, 3, data, flags), DVR_ERR_ORDER);
  CHECK_CODE(dvr_core_read(model, reader, 1, 2, data, flags), 0);
  CHECK_CODE(dvr_core_read(model, reader, 1, 3, data, flags), 0);
  CHECK_CODE(dvr_core_read(model, reader, 1, 3, data, flags), DVR_ERR_RANGE);

  /* cross-lane rows */
  CHECK_CODE(dvr_core_xlane(model, 6, 2, 0, 0, data, flags), DVR_ERR_NOTAG);
  CHECK_CODE(dvr_core_xlane(model, reader, 0, 0, 0, data, flags),
             DVR_ERR_OPERAND);
  CHECK_CODE(dvr_core_xlane(model, reader, 1, 0, 0, data, flags),
             DVR_ERR_OPERAND);
  CHECK_CODE(dvr_core_xlane(model, reader, 3, 0, 0, data, flags),
             DVR_ERR_OPERAND);
  CHECK_CODE(dvr_core_xlane(model, reader, 2, 64, 0, data, flags),
             DVR_ERR_RANGE);
  CHECK_CODE(dvr_core_xlane(model, reader, 2, 63, 0, data, flags), 0);
  CHECK_CODE(dvr_core_xlane(model, reader, 2, 0, 1, data, flags), 0);
  CHECK_CODE(dvr_core_xlane(model, reader, 2, 0, 0, data, flags),
             DVR_ERR_ORDER);
  CHECK_CODE(dvr_core_xlane(model, reader, 2, 64, 1, data, flags),
             DVR_ERR_RANGE);
  CHECK_CODE(dvr_core_commit(model, reader), 0);
  CHECK(dvr_core_in_flight(model) == 0, "finished reader not retired");
  CHECK_CODE(dvr_core_read(model, reader, 1, 3, data, flags), DVR_ERR_NOTAG);

  /* write rows */
  request = plain(model, 0, 0, 32);
  add_source(&request, 0, 8, 0);
  reader = issue(model, &request);
  CHECK_CODE(write_fill(model, reader, 0, 0, 1, 0), DVR_ERR_OPERAND);
  CHECK_CODE(write_fill(model, reader, 99, 0, 1, -1), DVR_ERR_OPERAND);
  CHECK_CODE(write_fill(model, 7, 0, 0, 1, 0), DVR_ERR_NOTAG);
  request = plain(model, 0, 0, 32);
  request.vstart = 16;
  add_dest(&request, 9, 0);
  writer = issue(model, &request);
  CHECK_CODE(write_fill(model, writer, 0, 0, 1, 0), DVR_ERR_RANGE);
  CHECK_CODE(write_fill(model, writer, 2, 0, 1, -1), DVR_ERR_RANGE);
  CHECK_CODE(write_fill(model, writer, 1, 0, 0, -1), 0);
  CHECK_CODE(write_fill(model, writer, 1, 0, 1, -1), 0);
  CHECK_CODE(write_fill(model, writer, 1, 0, 1, -1), DVR_ERR_CLOSED);
  CHECK_CODE(write_fill(model, writer, 1, 0, 0, 1), DVR_ERR_CLOSED);

  /* kill and commit rows */
  request = plain(model, 0, 0, 1);
  cross = issue(model, &request);
  CHECK_CODE(dvr_core_kill(model, 6, 0, 0), DVR_ERR_KILL);
  CHECK_CODE(dvr_core_kill(model, writer, 1, 0), DVR_ERR_KILL);
  CHECK_CODE(dvr_core_commit(model, writer), DVR_ERR_COMMIT);
  CHECK_CODE(dvr_core_commit(model, reader), 0);
  CHECK(dvr_core_in_flight(model) == 3, "unfinished reader retired");
  CHECK_CODE(dvr_core_kill(model, reader, 0, 0), DVR_ERR_KILL);
  CHECK_CODE(dvr_core_kill(model, cross, 1, 0), DVR_ERR_KILL);
  CHECK_CODE(dvr_core_commit(model, writer), 0);
  CHECK_CODE(dvr_core_kill(model, cross, 0, 0), 0);
  CHECK_CODE(dvr_core_commit(model, cross), DVR_ERR_COMMIT);
  CHECK(dvr_core_expected_tag(model) == cross, "kill did not rewind");
  CHECK_CODE(dvr_core_commit(model, cross), DVR_ERR_COMMIT);
  CHECK(dvr_core_errors(model) == 0, "unexpected ordering errors");
  dvr_core_free(model);
}

/* PROGRAM ORDER */

static void test_order(void) {
  dvr_core *model = make(&config_small);
  dvr_issue_request request;
  uint8_t data[DVR_MAX_DBYTES];
  uint8_t enables[DVR_MAX_ENABLE_BYTES];
  uint8_t flags[DVR_MAX_DBYTES];
  int first;
  int reader;
  int second;
  int late;
  int byte;

  seed(model, 4, 0);

  /* writer, reader, load writer, reader */
  request = plain(model, 0, 0, 32);
  add_dest(&request, 4, 0);
  first = issue(model, &request);
  request = plain(model, 0, 0, 32);
  add_source(&request, 1, 4, 0);
  reader = issue(model, &request);
  request = plain(model, 0, 0, 32);
  add_dest(&request, 4, 0);
  second = issue(model, &request);
  request = plain(model, 0, 0, 32);
  add_source(&request, 0, 4, 0);
  late = issue(model, &request);

  CHECK_CODE(write_fill(model, first, 0, 0x10, 1, 0), 0);
  CHECK_CODE(write_fill(model, first, 1, 0x30, 1, 0), 0);
  CHECK_CODE(write_fill(model, second, 0, 0x50, 1, -1), 0);
  fill(data, 0x70);
  memset(enables, 0, sizeof(enables));
  enables[0] = 0x0f;
  CHECK_CODE(dvr_core_write(model, second, 1, data, enables, 0, -1), 0);
  CHECK(dvr_core_errors(model) == 0, "load return flagged at handshake");

  CHECK_CODE(dvr_core_read(model, reader, 1, 0, data, flags), 0);
  CHECK_CODE(dvr_core_read(model, late, 0, 0, data + 0, flags), 0);
  for (byte = 0; byte < 16; byte++) {
    CHECK(data[byte] == 0x50 + byte && flags[byte], "late reader byte %d",
          byte);
  }
  CHECK_CODE(dvr_core_read(model, reader, 1, 1, data, flags), 0);
  for (byte = 0; byte < 16; byte++) {
    CHECK(data[byte] == 0x30 + byte && flags[byte], "reader byte %d", byte);
  }
  CHECK(dvr_core_errors(model) == 0, "reader between writers flagged");

  /* reader of a group still open in an older writer */
  CHECK_CODE(dvr_core_read(model, late, 0, 1, data, flags), 0);
  CHECK(dvr_core_errors(model) == 1, "RAW not flagged");
  for (byte = 0; byte < 16; byte++) {
    int value = byte < 4 ? 0x70 + byte : 0x30 + byte;
    CHECK(data[byte] == value, "open group byte %d is %02x", byte,
          data[byte]);
  }

  /* commit, fold behind an unfinished reader */
  CHECK_CODE(write_fill(model, second, 1, 0x90, 1, -1), 0);
  expect_peek(model, 4, 0, 0, seeded(model, 4, 0, 0), 1, __LINE__);
  CHECK_CODE(dvr_core_commit(model, first), 0);
  expect_peek(model, 4, 0, 0, 0x10, 1, __LINE__);
  CHECK_CODE(dvr_core_commit(model, reader), 0);
  CHECK_CODE(dvr_core_commit(model, second), 0);
  CHECK_CODE(dvr_core_commit(model, late), 0);
  CHECK(dvr_core_in_flight(model) == 0, "finished tags still in flight");
  expect_peek(model, 4, 0, 5, 0x50 + 5, 1, __LINE__);
  expect_peek(model, 4, 1, 2, 0x90 + 2, 1, __LINE__);
  expect_peek(model, 4, 1, 9, 0x90 + 9, 1, __LINE__);
  dvr_core_free(model);

  /* fold waits for the oldest instruction */
  model = make(&config_small);
  seed(model, 4, 0);
  request = plain(model, 0, 0, 32);
  add_source(&request, 1, 4, 0);
  reader = issue(model, &request);
  request = plain(model, 0, 0, 32);
  add_dest(&request, 4, 0);
  second = issue(model, &request);
  CHECK_CODE(write_fill(model, second, 0, 0x50, 1, -1), 0);
  CHECK_CODE(write_fill(model, second, 1, 0x60, 1, -1), 0);
  CHECK_CODE(dvr_core_commit(model, reader), 0);
  CHECK_CODE(dvr_core_commit(model, second), 0);
  CHECK(dvr_core_in_flight(model) == 1, "retired writer kept its slot");
  CHECK_CODE(write_fill(model, second, 1, 0x60, 1, -1), DVR_ERR_NOTAG);
  expect_peek(model, 4, 0, 0, seeded(model, 4, 0, 0), 1, __LINE__);
  CHECK_CODE(dvr_core_read(model, reader, 1, 0, data, flags), 0);
  CHECK(data[0] == seeded(model, 4, 0, 0), "reader saw a younger write");
  CHECK_CODE(dvr_core_read(model, reader, 1, 1, data, flags), 0);
  expect_peek(model, 4, 0, 0, 0x50, 1, __LINE__);
  expect_peek(model, 4, 1, 15, 0x60 + 15, 1, __LINE__);
  CHECK(dvr_core_in_flight(model) == 0, "tags left in flight");
  CHECK(dvr_core_errors(model) == 0, "unexpected ordering errors");
  dvr_core_free(model);
}

/* HAZARDS AT WRITE PORTS */

static void test_hazards(void) {
  dvr_core *model = make(&config_small);
  dvr_issue_request request;
  uint8_t data[DVR_MAX_DBYTES];
  uint8_t flags[DVR_MAX_DBYTES];
  int older;
  int younger;
  int cross;

  seed(model, 8, 1);

  /* WAW */
  request = plain(model, 0, 0, 32);
  add_dest(&request, 8, 0);
  older = issue(model, &request);
  request = plain(model, 0, 0, 32);
  add_dest(&request, 8, 0);
  younger = issue(model, &request);
  CHECK_CODE(write_fill(model, younger, 1, 0, 1, -1), 0);
  CHECK(dvr_core_errors(model) == 0, "load return flagged");
  CHECK_CODE(write_fill(model, younger, 0, 0, 1, 1), 0);
  CHECK(dvr_core_errors(model) == 1, "WAW not flagged");
  CHECK_CODE(dvr_core_kill(model, older, 0, 0), 0);

  /* WAR through a read port */
  request = plain(model, 0, 0, 32);
  add_source(&request, 2, 8, 0);
  older = issue(model, &request);
  request = plain(model, 0, 0, 32);
  add_dest(&request, 8, 0);
  younger = issue(model, &request);
  CHECK_CODE(dvr_core_read(model, older, 2, 0, data, flags), 0);
  CHECK_CODE(write_fill(model, younger, 0, 0, 1, 0), 0);
  CHECK(dvr_core_errors(model) == 1, "write after the read flagged");
  CHECK_CODE(write_fill(model, younger, 1, 0, 1, -1), 0);
  CHECK(dvr_core_errors(model) == 1, "load return flagged");
  CHECK_CODE(dvr_core_kill(model, younger, 0, 0), 0);
  request = plain(model, 0, 0, 32);
  add_dest(&request, 8, 0);
  younger = issue(model, &request);
  CHECK_CODE(write_fill(model, younger, 1, 0, 1, 1), 0);
  CHECK(dvr_core_errors(model) == 2, "WAR not flagged");
  CHECK_CODE(dvr_core_kill(model, older, 0, 0), 0);

  /* WAR through the cross-lane port */
  request = plain(model, 0, 1, 64);
  add_source(&request, 1, 8, 0);
  request.src_xlane = 2;
  cross = issue(model, &request);
  request = plain(model, 0, 0, 32);
  add_dest(&request, 9, 0);
  younger = issue(model, &request);
  CHECK_CODE(write_fill(model, younger, 1, 0, 1, 0), 0);
  CHECK(dvr_core_errors(model) == 3, "cross-lane WAR not flagged");
  CHECK_CODE(dvr_core_xlane(model, cross, 1, 0, 1, data, flags), 0);
  CHECK_CODE(write_fill(model, younger, 0, 0, 1, 0), 0);
  CHECK(dvr_core_errors(model) == 3, "write after release flagged");

  /* RAW through the cross-lane port */
  request = plain(model, 0, 1, 64);
  add_source(&request, 0, 8, 0);
  request.src_xlane = 1;
  cross = issue(model, &request);
  request = plain(model, 0, 0, 32);
  add_dest(&request, 10, 0);
  issue(model, &request);
  CHECK_CODE(dvr_core_xlane(model, cross, 0, 14, 0, data, flags), 0);
  CHECK(dvr_core_errors(model) == 3, "closed groups flagged");
  CHECK_CODE(dvr_core_kill(model, younger, 0, 0), 0);
  request = plain(model, 0, 0, 32);
  add_dest(&request, 9, 0);
  younger = issue(model, &request);
  request = plain(model, 0, 1, 64);
  add_source(&request, 0, 8, 0);
  request.src_xlane = 1;
  cross = issue(model, &request);
  CHECK_CODE(dvr_core_xlane(model, cross, 0, 14, 0, data, flags), 0);
  CHECK(dvr_core_errors(model) == 3, "window inside v8 flagged");
  CHECK_CODE(dvr_core_xlane(model, cross, 0, 20, 0, data, flags), 0);
  CHECK(dvr_core_errors(model) == 4, "cross-lane RAW not flagged");
  dvr_core_free(model);
}

/* KILL AND FAULT */

static void test_kill(void) {
  dvr_core *model = make(&config_small);
  dvr_issue_request request;
  uint8_t data[DVR_MAX_DBYTES];
  uint8_t flags[DVR_MAX_DBYTES];
  int victim;
  int reader;
  int younger;
  int older;
  int byte;

  seed(model, 8, 1);
  seed(model, 12, 1);
  seed(model, 14, 0);

  /* kill restores the value from before the killed writer */
  request = plain(model, 0, 0, 32);
  add_dest(&request, 8, 0);
  victim = issue(model, &request);
  request = plain(model, 0, 0, 32);
  add_source(&request, 1, 8, 0);
  reader = issue(model, &request);
  CHECK_CODE(write_fill(model, victim, 0, 0x33, 1, 0), 0);
  CHECK_CODE(dvr_core_read(model, reader, 1, 0, data, flags), 0);
  CHECK(data[0] == 0x33, "reader missed the older writer");
  CHECK_CODE(dvr_core_kill(model, victim, 0, 0), 0);
  CHECK(dvr_core_in_flight(model) == 0, "killed tags in flight");
  CHECK(dvr_core_expected_tag(model) == victim, "kill did not rewind");
  CHECK_CODE(dvr_core_read(model, reader, 1, 1, data, flags), DVR_ERR_NOTAG);
  request = plain(model, 0, 0, 32);
  add_source(&request, 1, 8, 0);
  reader = issue(model, &request);
  CHECK(reader == victim, "reissue took another tag");
  CHECK_CODE(dvr_core_read(model, reader, 1, 0, data, flags), 0);
  CHECK(data[0] == seeded(model, 8, 0, 0) && flags[0], "kill not restored");
  CHECK_CODE(dvr_core_kill(model, reader, 0, 0), 0);
  expect_peek(model, 8, 0, 0, seeded(model, 8, 0, 0), 1, __LINE__);

  /* fault at element 5 of an EEW 32 load */
  request = plain(model, 2, 0, 8);
  add_dest(&request, 12, 2);
  victim = issue(model, &request);
  request = plain(model, 0, 0, 16);
  add_dest(&request, 14, 0);
  younger = issue(model, &request);
  CHECK_CODE(write_fill(model, victim, 0, 0x40, 1, -1), 0);
  CHECK_CODE(write_fill(model, victim, 1, 0x50, 1, -1), 0);
  CHECK_CODE(write_fill(model, younger, 0, 0x60, 1, 0), 0);
  CHECK_CODE(dvr_core_kill(model, younger, 1, 0), DVR_ERR_KILL);
  CHECK_CODE(dvr_core_kill(model, victim, 1, 5), 0);
  CHECK(dvr_core_expected_tag(model) == victim, "fault did not rewind");
  CHECK(dvr_core_in_flight(model) == 0, "faulted tags in flight");
  for (byte = 0; byte < 16; byte++) {
    expect_peek(model, 12, 0, byte, 0x40 + byte, 1, __LINE__);
    expect_peek(model, 12, 1, byte,
                byte < 4 ? 0x50 + byte : seeded(model, 12, 1, byte), 1,
                __LINE__);
    expect_peek(model, 14, 0, byte, seeded(model, 14, 0, byte), 1, __LINE__);
  }

  /* fault behind an older committed instruction that is still writing */
  request = plain(model, 0, 0, 32);
  request.spec = 0;
  add_dest(&request, 20, 0);
  older = issue(model, &request);
  CHECK_CODE(dvr_core_commit(model, older), 0);
  request = plain(model, 0, 0, 32);
  add_dest(&request, 12, 0);
  victim = issue(model, &request);
  CHECK_CODE(write_fill(model, victim, 0, 0x77, 1, -1), 0);
  CHECK_CODE(dvr_core_kill(model, victim, 1, 0), 0);
  CHECK(dvr_core_in_flight(model) == 1, "older writer not in flight");
  CHECK_CODE(write_fill(model, victim, 1, 0x77, 1, -1), DVR_ERR_NOTAG);
  CHECK_CODE(write_fill(model, older, 0, 0x11, 1, 0), 0);
  CHECK_CODE(write_fill(model, older, 1, 0x22, 1, 0), 0);
  CHECK(dvr_core_in_flight(model) == 0, "older writer not retired");
  expect_peek(model, 12, 0, 3, 0x40 + 3, 1, __LINE__);
  expect_peek(model, 20, 1, 3, 0x22 + 3, 1, __LINE__);

  /* a non-speculative tag can be neither killed nor faulted */
  request = plain(model, 0, 0, 32);
  request.spec = 0;
  add_dest(&request, 14, 0);
  victim = issue(model, &request);
  request = plain(model, 0, 0, 32);
  add_source(&request, 1, 14, 0);
  reader = issue(model, &request);
  CHECK_CODE(write_fill(model, victim, 0, 0x80, 1, -1), 0);
  CHECK_CODE(dvr_core_kill(model, victim, 1, 4), DVR_ERR_KILL);
  CHECK_CODE(dvr_core_kill(model, victim, 0, 0), DVR_ERR_KILL);
  CHECK(dvr_core_in_flight(model) == 2, "refused kill dropped a tag");
  CHECK(dvr_core_expected_tag(model) == (reader + 1) % DVR_TAGS,
        "refused kill moved the expected tag");
  CHECK_CODE(dvr_core_read(model, reader, 1, 0, data, flags), 0);
  for (byte = 0; byte < 16; byte++) {
    CHECK(data[byte] == 0x80 + byte && flags[byte],
          "refused kill undid byte %d", byte);
  }
  CHECK_CODE(write_fill(model, victim, 1, 0x88, 1, 0), 0);
  CHECK_CODE(dvr_core_commit(model, victim), 0);
  CHECK_CODE(dvr_core_kill(model, reader, 0, 0), 0);
  CHECK(dvr_core_in_flight(model) == 0, "killed reader in flight");
  for (byte = 0; byte < 16; byte++) {
    expect_peek(model, 14, 0, byte, 0x80 + byte, 1, __LINE__);
    expect_peek(model, 14, 1, byte, 0x88 + byte, 1, __LINE__);
  }

  /* fault of an EEW 16 destination inside a group, younger ERR_NONSPEC */
  request = plain(model, 1, 0, 16);
  add_dest(&request, 12, 1);
  victim = issue(model, &request);
  request = plain(model, 0, 0, 32);
  request.spec = 0;
  add_dest(&request, 13, 0);
  younger = dvr_core_expected_tag(model);
  CHECK_CODE(dvr_core_issue(model, &request), DVR_ERR_NONSPEC);
  CHECK_CODE(dvr_core_kill(model, younger, 0, 0), DVR_ERR_KILL);
  CHECK_CODE(write_fill(model, victim, 0, 0xa0, 1, 0), 0);
  CHECK_CODE(write_fill(model, victim, 1, 0xb0, 1, -1), 0);
  CHECK_CODE(dvr_core_kill(model, victim, 1, 11), 0);
  CHECK(dvr_core_in_flight(model) == 0, "refused younger tag in flight");
  CHECK(dvr_core_expected_tag(model) == victim, "fault did not rewind");
  for (byte = 0; byte < 16; byte++) {
    expect_peek(model, 12, 0, byte, 0xa0 + byte, 1, __LINE__);
    expect_peek(model, 12, 1, byte,
                byte < 6 ? 0xb0 + byte : seeded(model, 12, 1, byte), 1,
                __LINE__);
  }
  CHECK(dvr_core_errors(model) == 0, "unexpected ordering errors");
  dvr_core_free(model);
}

/* ERR_UNDO REFUSAL */

static void test_undo_refusal(void) {
  dvr_core *model = make(&config_undo);
  dvr_issue_request request;
  uint8_t data[DVR_MAX_DBYTES];
  uint8_t enables[DVR_MAX_ENABLE_BYTES];
  int older;
  int victim;
  int group;

  seed(model, 2, 0);

  /* refused speculative, killed, then resent without the flag */
  request = plain(model, 0, 0, 16);
  add_dest(&request, 4, 0);
  older = issue(model, &request);
  request = plain(model, 0, 0, 72);
  add_dest(&request, 2, 0);
  victim = request.tag;
  CHECK_CODE(dvr_core_issue(model, &request), DVR_ERR_UNDO);
  CHECK_CODE(write_fill(model, victim, 0, 0x10, 1, 0), DVR_ERR_OPERAND);
  CHECK_CODE(dvr_core_kill(model, victim, 0, 0), 0);
  CHECK(dvr_core_expected_tag(model) == victim, "kill did not rewind");
  CHECK(dvr_core_in_flight(model) == 1, "refused tag still in flight");

  request.spec = 0;
  CHECK_CODE(dvr_core_issue(model, &request), DVR_ERR_NONSPEC);
  CHECK_CODE(dvr_core_kill(model, victim, 0, 0), DVR_ERR_KILL);
  CHECK_CODE(dvr_core_commit(model, older), 0);
  CHECK_CODE(dvr_core_commit(model, victim), 0);
  CHECK(dvr_core_in_flight(model) == 1, "open older writer retired");

  /* older committed but still writing */
  request.tag = dvr_core_expected_tag(model);
  victim = issue(model, &request);
  CHECK_CODE(dvr_core_kill(model, victim, 0, 0), DVR_ERR_KILL);
  CHECK_CODE(dvr_core_kill(model, victim, 1, 8), DVR_ERR_KILL);
  CHECK_CODE(write_fill(model, older, 0, 0x20, 1, 0), 0);
  CHECK_CODE(write_fill(model, older, 1, 0x28, 1, 0), 0);
  for (group = 0; group <= 8; group++) {
    CHECK_CODE(write_fill(model, victim, group, 0x30 + group, 1, -1), 0);
  }
  CHECK_CODE(dvr_core_commit(model, victim), 0);
  CHECK(dvr_core_in_flight(model) == 0, "resent tag not retired");
  expect_peek(model, 2, 8, 7, 0x30 + 8 + 7, 1, __LINE__);
  expect_peek(model, 2, 9, 0, seeded(model, 2, 9, 0), 1, __LINE__);
  expect_peek(model, 4, 1, 2, 0x28 + 2, 1, __LINE__);

  /* the resent load traps at element 20 and writes only below it */
  request = plain(model, 0, 0, 72);
  request.spec = 0;
  add_dest(&request, 2, 0);
  victim = issue(model, &request);
  CHECK_CODE(write_fill(model, victim, 0, 0x40, 1, -1), 0);
  CHECK_CODE(write_fill(model, victim, 1, 0x48, 1, -1), 0);
  memset(data, 0, sizeof(data));
  memset(enables, 0, sizeof(enables));
  enables[0] = 0x0f;
  CHECK_CODE(dvr_core_write(model, victim, 2, data, enables, 1, -1), 0);
  CHECK_CODE(dvr_core_kill(model, victim, 1, 20), DVR_ERR_KILL);
  enables[0] = 0;
  for (group = 3; group <= 8; group++) {
    CHECK_CODE(dvr_core_write(model, victim, group, data, enables, 1, -1), 0);
  }
  CHECK_CODE(dvr_core_commit(model, victim), 0);
  CHECK(dvr_core_in_flight(model) == 0, "trapped load not retired");
  expect_peek(model, 2, 1, 7, 0x48 + 7, 1, __LINE__);
  expect_peek(model, 2, 2, 3, 0, 1, __LINE__);
  expect_peek(model, 2, 2, 4, 0x30 + 2 + 4, 1, __LINE__);
  expect_peek(model, 2, 3, 0, 0x30 + 3, 1, __LINE__);
  CHECK(dvr_core_errors(model) == 0, "unexpected ordering errors");
  dvr_core_free(model);
}

/* UNDO LOG COUNTS */

static const dvr_config config_narrow = {1024, 1, 16, 64, 3, 1, 8, 32};

static void expect_free(dvr_core *model, const int *want, int line) {
  int sub;

  for (sub = 0; sub < dvr_core_undo_sublogs(model); sub++) {
    check(dvr_core_undo_free(model, sub) == want[sub], line,
          "sub-log %d has %d free entries, expected %d", sub,
          dvr_core_undo_free(model, sub), want[sub]);
  }
}

static void test_undo_counts(void) {
  dvr_core *model = make(&config_narrow);
  dvr_issue_request request;
  uint8_t data[DVR_MAX_DBYTES];
  uint8_t enables[DVR_MAX_ENABLE_BYTES];
  int full[8] = {1, 1, 1, 1, 1, 1, 1, 1};
  int none[8] = {0, 0, 0, 0, 0, 0, 0, 0};
  int first;
  int second;
  int tag;

  /* BANKS 16 over eight sub-logs of one entry */
  CHECK(dvr_core_undo_sublogs(model) == 8, "narrow build has %d sub-logs",
        dvr_core_undo_sublogs(model));
  CHECK(dvr_core_undo_sub_depth(model) == 1, "narrow sub-log depth %d",
        dvr_core_undo_sub_depth(model));
  CHECK(dvr_core_undo_need(model, 0, 0, 15) == 2, "v0 needs %d",
        dvr_core_undo_need(model, 0, 0, 15));
  expect_free(model, full, __LINE__);

  /* eight groups fill every sub-log once, and a commit frees them */
  request = plain(model, 0, 0, 64);
  add_dest(&request, 0, 0);
  tag = issue(model, &request);
  expect_free(model, none, __LINE__);
  CHECK_CODE(dvr_core_commit(model, tag), 0);
  expect_free(model, full, __LINE__);
  for (first = 0; first < 8; first++) {
    CHECK_CODE(write_fill(model, tag, first, first, 1, 0), 0);
  }
  CHECK(dvr_core_undo_live(model) == 0, "committed writes counted live");

  /* group 8 of v0 shares bank 8's sub-log with group 0 */
  request = plain(model, 0, 0, 72);
  add_dest(&request, 0, 0);
  tag = request.tag;
  CHECK_CODE(dvr_core_issue(model, &request), DVR_ERR_UNDO);
  expect_free(model, full, __LINE__);
  CHECK_CODE(dvr_core_kill(model, tag, 0, 0), 0);
  request = plain(model, 0, 0, 72);
  request.vstart = 8;
  add_dest(&request, 0, 0);
  tag = issue(model, &request);
  expect_free(model, none, __LINE__);
  CHECK_CODE(dvr_core_kill(model, tag, 0, 0), 0);
  expect_free(model, full, __LINE__);

  /* v1 is skewed by one bank, so group 8 falls on group 0's sub-log */
  request = plain(model, 0, 0, 64);
  add_dest(&request, 1, 0);
  tag = issue(model, &request);
  CHECK_CODE(dvr_core_kill(model, tag, 0, 0), 0);
  request = plain(model, 0, 0, 72);
  add_dest(&request, 1, 0);
  tag = request.tag;
  CHECK_CODE(dvr_core_issue(model, &request), DVR_ERR_UNDO);
  CHECK_CODE(dvr_core_kill(model, tag, 0, 0), 0);

  /* an element-0 destination and a non-speculative one reserve nothing */
  request = plain(model, 0, 3, 1024);
  request.vd_elem0 = 1;
  add_dest(&request, 3, 0);
  tag = issue(model, &request);
  {
    int want[8] = {1, 1, 1, 0, 1, 1, 1, 1};
    expect_free(model, want, __LINE__);
  }
  CHECK_CODE(dvr_core_commit(model, tag), 0);
  CHECK_CODE(write_fill(model, tag, 0, 0x50, 1, 0), 0);
  request = plain(model, 0, 3, 1024);
  request.spec = 0;
  add_dest(&request, 8, 0);
  tag = issue(model, &request);
  expect_free(model, full, __LINE__);
  CHECK_CODE(dvr_core_commit(model, tag), 0);
  CHECK_CODE(dvr_core_kill(model, tag, 0, 0), DVR_ERR_KILL);
  dvr_core_free(model);

  /* LIVE ENTRIES */
  model = make(&config_small);
  request = plain(model, 0, 0, 32);
  add_dest(&request, 8, 0);
  first = issue(model, &request);
  {
    int want[4] = {8, 7, 7, 8};
    expect_free(model, want, __LINE__);
  }
  CHECK_CODE(write_fill(model, first, 0, 0x10, 0, 0), 0);
  CHECK(dvr_core_undo_live(model) == 1, "live %d after one write",
        dvr_core_undo_live(model));
  CHECK_CODE(write_fill(model, first, 0, 0x18, 1, 0), 0);
  CHECK(dvr_core_undo_live(model) == 1, "live %d after a second write",
        dvr_core_undo_live(model));
  memset(data, 0, sizeof(data));
  memset(enables, 0, sizeof(enables));
  CHECK_CODE(dvr_core_write(model, first, 1, data, enables, 1, 0), 0);
  CHECK(dvr_core_undo_live(model) == 1, "live %d after an empty write",
        dvr_core_undo_live(model));

  request = plain(model, 0, 0, 32);
  add_dest(&request, 8, 0);
  second = issue(model, &request);
  {
    int want[4] = {8, 6, 6, 8};
    expect_free(model, want, __LINE__);
  }
  CHECK_CODE(write_fill(model, second, 0, 0x20, 1, -1), 0);
  CHECK_CODE(write_fill(model, second, 1, 0x28, 1, -1), 0);
  CHECK(dvr_core_undo_live(model) == 3, "live %d with two writers",
        dvr_core_undo_live(model));
  CHECK_CODE(dvr_core_commit(model, first), 0);
  CHECK(dvr_core_undo_live(model) == 2, "live %d after the commit",
        dvr_core_undo_live(model));
  {
    int want[4] = {8, 7, 7, 8};
    expect_free(model, want, __LINE__);
  }

  /* a fault element at or above vl is refused, as is an unaligned one of
     a mask destination */
  CHECK_CODE(dvr_core_kill(model, second, 1, 32), DVR_ERR_KILL);
  CHECK_CODE(dvr_core_kill(model, second, 1, -1), DVR_ERR_KILL);

  /* a fault releases the reservations of the faulting tag */
  CHECK_CODE(dvr_core_kill(model, second, 1, 4), 0);
  CHECK(dvr_core_undo_live(model) == 0, "live %d after the fault",
        dvr_core_undo_live(model));
  {
    int want[4] = {8, 8, 8, 8};
    expect_free(model, want, __LINE__);
  }
  dvr_core_free(model);

  model = make(&config_small);
  request = plain(model, 0, 3, 200);
  add_dest(&request, 4, DVR_EEW_1);
  tag = issue(model, &request);
  CHECK_CODE(dvr_core_kill(model, tag, 1, 12), DVR_ERR_KILL);
  CHECK_CODE(dvr_core_kill(model, tag, 1, 200), DVR_ERR_KILL);
  CHECK_CODE(dvr_core_kill(model, tag, 1, 16), 0);
  CHECK(dvr_core_in_flight(model) == 0, "faulted mask writer still in flight");
  dvr_core_free(model);
}

/* RESET */

static void run_cycles(dvr_core *model, int count, int kill_ready) {
  int index;

  for (index = 0; index < count; index++) {
    dvr_core_cycle(model, kill_ready);
  }
}

static void test_reset(void) {
  dvr_core *model = make(&config_small);
  dvr_issue_request request;
  uint8_t data[DVR_MAX_DBYTES];
  uint8_t enables[DVR_MAX_ENABLE_BYTES];
  int tag;
  int byte;

  expect_peek(model, 0, 0, 0, 0, 0, __LINE__);
  seed(model, 4, 0);
  seed(model, 8, 0);
  seed(model, 9, 0);
  seed(model, 10, 0);
  run_cycles(model, DVR_SETTLE_CYCLES, 1);

  /* a fold that may still sit in a write queue */
  seed(model, 6, 0);
  run_cycles(model, 3, 0);

  /* in-flight writes become unknown */
  request = plain(model, 0, 0, 32);
  add_dest(&request, 4, 0);
  tag = issue(model, &request);
  fill(data, 0x20);
  memset(enables, 0, sizeof(enables));
  enables[0] = 0xff;
  CHECK_CODE(dvr_core_write(model, tag, 0, data, enables, 0, 0), 0);

  /* a restore that may not have drained */
  request = plain(model, 0, 0, 32);
  add_dest(&request, 8, 0);
  tag = issue(model, &request);
  CHECK_CODE(write_fill(model, tag, 1, 0x30, 1, 0), 0);
  request = plain(model, 0, 0, 32);
  add_dest(&request, 9, 0);
  issue(model, &request);
  CHECK_CODE(dvr_core_kill(model, tag, 0, 0), 0);
  run_cycles(model, 1, 1);

  dvr_core_reset(model);
  CHECK(dvr_core_expected_tag(model) == 0, "reset kept the tag");
  CHECK(dvr_core_in_flight(model) == 0, "reset kept tags in flight");
  for (byte = 0; byte < 16; byte++) {
    expect_peek(model, 4, 0, byte, seeded(model, 4, 0, byte), byte >= 8,
                __LINE__);
    expect_peek(model, 4, 1, byte, seeded(model, 4, 1, byte), 1, __LINE__);
    expect_peek(model, 8, 0, byte, seeded(model, 8, 0, byte), 1, __LINE__);
    expect_peek(model, 8, 1, byte, 0, 0, __LINE__);
    expect_peek(model, 6, 0, byte, 0, 0, __LINE__);
    expect_peek(model, 10, 1, byte, seeded(model, 10, 1, byte), 1, __LINE__);
  }

  /* a drained restore survives a reset */
  request = plain(model, 0, 0, 32);
  add_dest(&request, 10, 0);
  tag = issue(model, &request);
  CHECK(tag == 0, "first tag after reset is %d", tag);
  CHECK_CODE(write_fill(model, tag, 0, 0x30, 1, 0), 0);
  CHECK_CODE(dvr_core_kill(model, tag, 0, 0), 0);
  run_cycles(model, 1, 1);
  run_cycles(model, 2, 0);
  run_cycles(model, 1, 1);
  dvr_core_reset(model);
  expect_peek(model, 10, 0, 7, seeded(model, 10, 0, 7), 1, __LINE__);
  dvr_core_free(model);
}

/* PORT STAGE HELPERS */

static void test_stage(void) {
  dvr_core *model = make(&config_small);
  dvr_issue_request request;
  uint8_t data[DVR_MAX_DBYTES];
  uint8_t flags[DVR_MAX_DBYTES];
  uint8_t enables[DVR_MAX_ENABLE_BYTES];
  int reader;
  int writer;
  int byte;

  seed(model, 4, 1);
  seed(model, 12, 0);
  run_cycles(model, DVR_SETTLE_CYCLES, 1);

  /* write codes change nothing */
  request = plain(model, 0, 0, 32);
  request.vstart = 16;
  add_dest(&request, 12, 0);
  writer = issue(model, &request);
  CHECK_CODE(dvr_core_write_code(model, 7, 1), DVR_ERR_NOTAG);
  CHECK_CODE(dvr_core_write_code(model, writer, 0), DVR_ERR_RANGE);
  CHECK_CODE(dvr_core_write_code(model, writer, 1), 0);
  CHECK_CODE(dvr_core_write_code(model, writer, 1), 0);
  CHECK_CODE(write_fill(model, writer, 1, 0x40, 1, 0), 0);
  CHECK_CODE(dvr_core_write_code(model, writer, 1), DVR_ERR_CLOSED);
  CHECK_CODE(dvr_core_commit(model, writer), 0);
  run_cycles(model, DVR_SETTLE_CYCLES, 1);

  /* read pointer */
  request = plain(model, 0, 1, 64);
  request.vstart = 16;
  add_source(&request, 1, 4, 0);
  add_dest(&request, 12, 0);
  reader = issue(model, &request);
  CHECK(dvr_core_next_group(model, reader, 1) == 1, "next group at issue");
  CHECK(dvr_core_next_group(model, reader, 0) == -1, "next group of vs1");
  CHECK(dvr_core_next_group(model, 6, 1) == -1, "next group of a free tag");
  CHECK_CODE(dvr_core_read(model, reader, 1, 1, data, flags), 0);
  CHECK_CODE(dvr_core_read(model, reader, 1, 2, data, flags), 0);
  CHECK(dvr_core_next_group(model, reader, 1) == 3, "next group after two");
  CHECK_CODE(dvr_core_read(model, reader, 1, 3, data, flags), 0);
  CHECK(dvr_core_next_group(model, reader, 1) == -1, "next group at the end");

  /* a write lost in a port stage at reset */
  memset(enables, 0, sizeof(enables));
  enables[0] = 0x0f;
  dvr_core_write_lost(model, reader, 1, enables);
  dvr_core_write_lost(model, reader, 0, enables);
  dvr_core_reset(model);
  for (byte = 0; byte < 16; byte++) {
    expect_peek(model, 12, 1, byte, 0x40 + byte, byte >= 4, __LINE__);
    expect_peek(model, 12, 0, byte, seeded(model, 12, 0, byte), 1, __LINE__);
  }
  CHECK(dvr_core_errors(model) == 0, "unexpected ordering errors");
  dvr_core_free(model);
}

/* CROSS-LANE WINDOWS */

static void expect_window(dvr_core *model, int tag, int opnd, int index,
                          int reg, int offset, int span, int line) {
  uint8_t data[DVR_MAX_DBYTES];
  uint8_t flags[DVR_MAX_DBYTES];
  int dbytes = dvr_core_dbytes(model);
  int byte;
  int code = dvr_core_xlane(model, tag, opnd, index, 0, data, flags);

  check(code == 0, line, "cross-lane request refused with %d", code);
  for (byte = 0; byte < dbytes; byte++) {
    int position = offset + byte;
    int value = position < span
                    ? pattern(reg * dvr_core_wpr(model) + position / dbytes,
                              position % dbytes)
                    : 0;
    check(data[byte] == value && flags[byte] == 1, line,
          "window byte %d is %02x, expected %02x", byte, data[byte], value);
  }
}

static void test_xlane(void) {
  dvr_core *model = make(&config_small);
  dvr_issue_request request;
  uint8_t data[DVR_MAX_DBYTES];
  uint8_t flags[DVR_MAX_DBYTES];
  int tag;

  seed(model, 16, 1);
  seed(model, 5, 0);
  seed(model, 7, 0);

  /* EEW 32 at EMUL 2, 64 bytes */
  request = plain(model, 2, 1, 16);
  add_source(&request, 1, 16, 2);
  request.src_xlane = 2;
  tag = issue(model, &request);
  expect_window(model, tag, 1, 2, 16, 8, 64, __LINE__);
  expect_window(model, tag, 1, 13, 16, 52, 64, __LINE__);
  expect_window(model, tag, 1, 15, 16, 60, 64, __LINE__);
  CHECK_CODE(dvr_core_xlane(model, tag, 1, 16, 0, data, flags), DVR_ERR_RANGE);
  CHECK_CODE(dvr_core_commit(model, tag), 0);
  CHECK(dvr_core_in_flight(model) == 1, "unreleased operand retired");
  CHECK_CODE(dvr_core_xlane(model, tag, 1, 0, 1, data, flags), 0);
  CHECK(dvr_core_in_flight(model) == 0, "released operand not retired");

  /* EEW 1, the byte offset rounds down */
  request = plain(model, 0, 0, 32);
  add_source(&request, 0, 5, DVR_EEW_1);
  request.src_xlane = 1;
  tag = issue(model, &request);
  expect_window(model, tag, 0, 100, 5, 12, 32, __LINE__);
  expect_window(model, tag, 0, 255, 5, 31, 32, __LINE__);
  CHECK_CODE(dvr_core_xlane(model, tag, 0, 256, 0, data, flags),
             DVR_ERR_RANGE);

  /* fractional EMUL 1/2, 16 bytes */
  request = plain(model, 0, 7, 16);
  add_source(&request, 2, 7, 0);
  request.src_xlane = 4;
  tag = issue(model, &request);
  expect_window(model, tag, 2, 10, 7, 10, 16, __LINE__);
  CHECK_CODE(dvr_core_xlane(model, tag, 2, 16, 0, data, flags),
             DVR_ERR_RANGE);

  /* fractional EMUL 1/4, 8 bytes, less than a group */
  request = plain(model, 0, 6, 8);
  add_source(&request, 1, 7, 0);
  request.src_xlane = 2;
  tag = issue(model, &request);
  expect_window(model, tag, 1, 3, 7, 3, 8, __LINE__);
  CHECK_CODE(dvr_core_xlane(model, tag, 1, 8, 0, data, flags), DVR_ERR_RANGE);
  CHECK(dvr_core_errors(model) == 0, "unexpected ordering errors");
  dvr_core_free(model);
}

/* EMPTY CROSS-LANE BODIES */

/* A window is not bounded by the body, so a cross-lane operand is held
   until its request with last even when vl is 0. */
static void test_xlane_empty(void) {
  dvr_core *model = make(&config_small);
  dvr_issue_request request;
  uint8_t data[DVR_MAX_DBYTES];
  uint8_t flags[DVR_MAX_DBYTES];
  int writer;
  int reader;
  int younger;
  int byte;

  seed(model, 7, 0);

  /* EEW 64 at EMUL 1/8, a group of 4 bytes */
  request = plain(model, 3, 5, 0);
  add_source(&request, 1, 7, 3);
  request.src_xlane = 2;
  reader = issue(model, &request);
  expect_window(model, reader, 1, 0, 7, 0, 4, __LINE__);
  CHECK_CODE(dvr_core_xlane(model, reader, 1, 1, 0, data, flags),
             DVR_ERR_RANGE);
  CHECK_CODE(dvr_core_commit(model, reader), 0);
  CHECK(dvr_core_in_flight(model) == 1,
        "empty cross-lane operand retired before its last request");
  CHECK_CODE(dvr_core_xlane(model, reader, 1, 0, 1, data, flags), 0);
  CHECK(dvr_core_in_flight(model) == 0,
        "empty cross-lane operand not retired after its last request");

  /* EEW 8 at EMUL 1, every window up to the last byte */
  request = plain(model, 0, 0, 0);
  add_source(&request, 2, 7, 0);
  request.src_xlane = 4;
  reader = issue(model, &request);
  expect_window(model, reader, 2, 0, 7, 0, 32, __LINE__);
  expect_window(model, reader, 2, 20, 7, 20, 32, __LINE__);
  expect_window(model, reader, 2, 31, 7, 31, 32, __LINE__);
  CHECK_CODE(dvr_core_xlane(model, reader, 2, 32, 0, data, flags),
             DVR_ERR_RANGE);
  CHECK_CODE(dvr_core_xlane(model, reader, 2, 16, 1, data, flags), 0);
  CHECK_CODE(dvr_core_xlane(model, reader, 2, 0, 0, data, flags),
             DVR_ERR_ORDER);
  CHECK_CODE(dvr_core_commit(model, reader), 0);
  CHECK(dvr_core_in_flight(model) == 0, "released reader not retired");

  /* RAW on an older writer, WAR on a younger one */
  request = plain(model, 0, 0, 32);
  add_dest(&request, 7, 0);
  writer = issue(model, &request);
  CHECK_CODE(write_fill(model, writer, 1, 0x40, 1, 0), 0);
  request = plain(model, 0, 0, 0);
  add_source(&request, 2, 7, 0);
  request.src_xlane = 4;
  reader = issue(model, &request);
  CHECK_CODE(dvr_core_xlane(model, reader, 2, 16, 0, data, flags), 0);
  for (byte = 0; byte < 16; byte++) {
    CHECK(data[byte] == 0x40 + byte, "window byte %d is %02x", byte,
          data[byte]);
  }
  CHECK(dvr_core_errors(model) == 0, "closed group flagged");
  CHECK_CODE(dvr_core_xlane(model, reader, 2, 4, 0, data, flags), 0);
  CHECK(dvr_core_errors(model) == 1, "RAW of an empty body not flagged");
  request = plain(model, 0, 0, 32);
  add_dest(&request, 7, 0);
  younger = issue(model, &request);
  CHECK_CODE(write_fill(model, younger, 1, 0x80, 1, 0), 0);
  CHECK(dvr_core_errors(model) == 2, "WAR of an empty body not flagged");
  CHECK_CODE(write_fill(model, writer, 0, 0x50, 1, 0), 0);
  CHECK_CODE(dvr_core_xlane(model, reader, 2, 4, 1, data, flags), 0);
  CHECK(data[0] == 0x54 && data[12] == 0x40,
        "window bytes 0 and 12 are %02x and %02x after the closing write",
        data[0], data[12]);
  CHECK_CODE(write_fill(model, younger, 0, 0x90, 1, 0), 0);
  CHECK(dvr_core_errors(model) == 2, "write after the release flagged");
  CHECK_CODE(dvr_core_commit(model, writer), 0);
  CHECK_CODE(dvr_core_commit(model, reader), 0);
  CHECK_CODE(dvr_core_commit(model, younger), 0);
  CHECK(dvr_core_in_flight(model) == 0, "RAW and WAR tags left in flight");

  /* a kill releases the operand */
  request = plain(model, 0, 0, 0);
  add_source(&request, 2, 7, 0);
  request.src_xlane = 4;
  reader = issue(model, &request);
  CHECK_CODE(dvr_core_xlane(model, reader, 2, 4, 0, data, flags), 0);
  CHECK_CODE(dvr_core_kill(model, reader, 0, 0), 0);
  CHECK(dvr_core_in_flight(model) == 0, "killed reader left in flight");
  CHECK_CODE(dvr_core_xlane(model, reader, 2, 0, 1, data, flags),
             DVR_ERR_NOTAG);
  request = plain(model, 0, 0, 32);
  add_dest(&request, 7, 0);
  writer = issue(model, &request);
  CHECK_CODE(write_fill(model, writer, 0, 0x60, 1, 0), 0);
  CHECK(dvr_core_errors(model) == 2, "write after the kill flagged");
  dvr_core_free(model);
}

/* WINDOWS WITHOUT A REQUEST */

static void expect_window_at(dvr_core *model, int tag, int opnd, int index,
                             const uint8_t *image, int span, int offset,
                             int line) {
  uint8_t data[DVR_MAX_DBYTES];
  uint8_t flags[DVR_MAX_DBYTES];
  int dbytes = dvr_core_dbytes(model);
  int byte;
  int code = dvr_core_window(model, tag, opnd, index, data, flags);

  check(code == 0, line, "window of index %d refused with %d", index, code);
  for (byte = 0; byte < DVR_MAX_DBYTES; byte++) {
    int position = offset + byte;
    int value = byte < dbytes && position < span ? image[position] : 0;
    int known = byte < dbytes;
    check(data[byte] == value && flags[byte] == known, line,
          "index %d window byte %d is %02x known %d, expected %02x known %d",
          index, byte, data[byte], flags[byte], value, known);
  }
}

/* Register group bytes as seed() wrote them */
static void seeded_image(dvr_core *model, int reg, int bytes, uint8_t *image) {
  int dbytes = dvr_core_dbytes(model);
  int position;

  for (position = 0; position < bytes; position++) {
    image[position] =
        pattern(reg * dvr_core_wpr(model) + position / dbytes, position % dbytes);
  }
}

static void test_window(void) {
  dvr_core *model = make(&config_small);
  dvr_issue_request request;
  uint8_t image[256];
  uint8_t data[DVR_MAX_DBYTES];
  uint8_t flags[DVR_MAX_DBYTES];
  int older;
  int reader;
  int younger;
  int tag;
  int byte;

  seed(model, 8, 3);
  seed(model, 16, 0);
  seed(model, 17, 0);
  seed(model, 24, 0);

  /* EEW 8 at LMUL 8, v8 to v15, 256 bytes */
  request = plain(model, 0, 3, 256);
  add_source(&request, 1, 8, 0);
  add_source(&request, 2, 8, 0);
  request.src_xlane = 2;
  reader = issue(model, &request);
  seeded_image(model, 8, 256, image);
  expect_window_at(model, reader, 1, 0, image, 256, 0, __LINE__);
  expect_window_at(model, reader, 1, 16, image, 256, 16, __LINE__);
  expect_window_at(model, reader, 1, 21, image, 256, 21, __LINE__);
  expect_window_at(model, reader, 1, 31, image, 256, 31, __LINE__);
  expect_window_at(model, reader, 1, 240, image, 256, 240, __LINE__);
  expect_window_at(model, reader, 1, 243, image, 256, 243, __LINE__);
  expect_window_at(model, reader, 1, 255, image, 256, 255, __LINE__);
  CHECK_CODE(dvr_core_window(model, reader, 1, 256, data, flags),
             DVR_ERR_RANGE);
  CHECK_CODE(dvr_core_window(model, reader, 1, -1, data, flags),
             DVR_ERR_RANGE);
  CHECK_CODE(dvr_core_window(model, reader, 0, 0, data, flags),
             DVR_ERR_OPERAND);
  CHECK_CODE(dvr_core_window(model, (reader + 4) % 8, 1, 0, data, flags),
             DVR_ERR_NOTAG);
  for (byte = 0; byte < 16; byte++) {
    CHECK(data[byte] == 0 && flags[byte] == 1, "refused window byte %d",
          byte);
  }

  /* an ordinary operand has a window too, and nothing is released */
  expect_window_at(model, reader, 2, 40, image, 256, 40, __LINE__);
  CHECK_CODE(dvr_core_xlane(model, reader, 1, 250, 1, data, flags), 0);
  expect_window_at(model, reader, 1, 250, image, 256, 250, __LINE__);
  CHECK_CODE(dvr_core_xlane(model, reader, 1, 250, 1, data, flags),
             DVR_ERR_ORDER);
  for (byte = 0; byte < 256; byte += 16) {
    CHECK_CODE(dvr_core_read(model, reader, 2, byte / 16, data, flags), 0);
  }
  CHECK_CODE(dvr_core_commit(model, reader), 0);
  CHECK(dvr_core_in_flight(model) == 0, "released reader not retired");

  /* EEW 1: the offset is the index over 8, rounded down */
  request = plain(model, 0, 0, 32);
  add_source(&request, 0, 16, DVR_EEW_1);
  request.src_xlane = 1;
  tag = issue(model, &request);
  seeded_image(model, 16, 32, image);
  expect_window_at(model, tag, 0, 7, image, 32, 0, __LINE__);
  expect_window_at(model, tag, 0, 9, image, 32, 1, __LINE__);
  expect_window_at(model, tag, 0, 135, image, 32, 16, __LINE__);
  expect_window_at(model, tag, 0, 255, image, 32, 31, __LINE__);
  CHECK_CODE(dvr_core_window(model, tag, 0, 256, data, flags),
             DVR_ERR_RANGE);
  CHECK_CODE(dvr_core_xlane(model, tag, 0, 0, 1, data, flags), 0);
  CHECK_CODE(dvr_core_commit(model, tag), 0);

  /* EEW 64 at LMUL 1 */
  request = plain(model, 3, 0, 4);
  add_source(&request, 1, 17, 3);
  request.src_xlane = 2;
  tag = issue(model, &request);
  seeded_image(model, 17, 32, image);
  expect_window_at(model, tag, 1, 2, image, 32, 16, __LINE__);
  expect_window_at(model, tag, 1, 3, image, 32, 24, __LINE__);
  CHECK_CODE(dvr_core_window(model, tag, 1, 4, data, flags), DVR_ERR_RANGE);
  CHECK_CODE(dvr_core_xlane(model, tag, 1, 0, 1, data, flags), 0);
  CHECK_CODE(dvr_core_commit(model, tag), 0);

  /* EMUL 1/4: bytes 8 to 15 of the register lie past the group */
  request = plain(model, 1, 6, 4);
  add_source(&request, 1, 24, 1);
  request.src_xlane = 2;
  tag = issue(model, &request);
  seeded_image(model, 24, 8, image);
  expect_window_at(model, tag, 1, 0, image, 8, 0, __LINE__);
  expect_window_at(model, tag, 1, 1, image, 8, 2, __LINE__);
  expect_window_at(model, tag, 1, 3, image, 8, 6, __LINE__);
  CHECK_CODE(dvr_core_window(model, tag, 1, 4, data, flags), DVR_ERR_RANGE);
  CHECK_CODE(dvr_core_xlane(model, tag, 1, 0, 1, data, flags), 0);
  CHECK_CODE(dvr_core_commit(model, tag), 0);

  /* program order: an older writer shows, a younger one does not */
  request = plain(model, 0, 0, 16);
  add_dest(&request, 17, 0);
  older = issue(model, &request);
  CHECK_CODE(write_fill(model, older, 0, 0x40, 1, 0), 0);
  request = plain(model, 0, 1, 64);
  add_source(&request, 1, 16, 0);
  request.src_xlane = 2;
  reader = issue(model, &request);
  request = plain(model, 0, 0, 16);
  add_dest(&request, 17, 0);
  younger = issue(model, &request);
  CHECK_CODE(write_fill(model, younger, 0, 0x90, 1, 1), 0);
  CHECK(dvr_core_errors(model) == 1, "younger write before the release");
  seeded_image(model, 16, 64, image);
  for (byte = 0; byte < 16; byte++) {
    image[32 + byte] = (uint8_t)(0x40 + byte);
  }
  expect_window_at(model, reader, 1, 24, image, 64, 24, __LINE__);
  expect_window_at(model, reader, 1, 40, image, 64, 40, __LINE__);
  CHECK_CODE(dvr_core_xlane(model, reader, 1, 40, 1, data, flags), 0);
  for (byte = 0; byte < 16; byte++) {
    CHECK(data[byte] == image[40 + byte], "released window byte %d", byte);
  }
  CHECK_CODE(dvr_core_commit(model, older), 0);
  CHECK_CODE(dvr_core_commit(model, reader), 0);
  CHECK_CODE(dvr_core_commit(model, younger), 0);
  CHECK(dvr_core_in_flight(model) == 0, "window instructions left in flight");
  dvr_core_free(model);
}

/* SEGMENT OPERANDS */

static void segment_request(dvr_issue_request *request, int fields) {
  request->nf = fields - 1;
}

/* Destination byte of a segment load written with fill(base + group) */
static void expect_fields(dvr_core *model, int reg, int fields, int regs,
                          int groups, int base, int line) {
  int wpr = dvr_core_wpr(model);
  int field;
  int group;

  for (field = 0; field < fields; field++) {
    for (group = 0; group < groups; group++) {
      int part = field * regs * wpr + group;
      expect_peek(model, reg + part / wpr, part % wpr, 3,
                  (uint8_t)(base + part * 16 + 3), 1, line);
    }
  }
}

static void test_segments(void) {
  dvr_core *model = make(&config_small);
  dvr_issue_request request;
  uint8_t data[DVR_MAX_DBYTES];
  uint8_t flags[DVR_MAX_DBYTES];
  int seven[4] = {7, 7, 7, 7};
  int order[6] = {0, 2, 4, 1, 3, 5};
  int seen[6];
  int tag;
  int reader;
  int writer;
  int group;
  int field;
  int byte;
  int step;

  seed(model, 8, 3);
  seed(model, 16, 3);
  seed(model, 24, 3);

  /* nf 2 at EMUL 1: the fields are v8 and v9, groups 0 to 3 */
  request = plain(model, 0, 0, 32);
  add_dest(&request, 8, 0);
  segment_request(&request, 2);
  tag = issue(model, &request);
  expect_free(model, seven, __LINE__);
  for (group = 0; group < 4; group++) {
    CHECK_CODE(write_fill(model, tag, group, 0x10 + group * 16, 1, -1), 0);
  }
  CHECK_CODE(write_fill(model, tag, 4, 0, 1, -1), DVR_ERR_RANGE);
  CHECK_CODE(dvr_core_commit(model, tag), 0);
  expect_fields(model, 8, 2, 1, 2, 0x10, __LINE__);

  /* a body of group 1: group 2 lies between the bodies, group 0 before */
  request = plain(model, 0, 0, 24);
  request.vstart = 16;
  add_dest(&request, 8, 0);
  segment_request(&request, 2);
  tag = issue(model, &request);
  CHECK_CODE(write_fill(model, tag, 0, 0, 1, -1), DVR_ERR_RANGE);
  CHECK_CODE(write_fill(model, tag, 2, 0, 1, -1), DVR_ERR_CLOSED);
  CHECK_CODE(write_fill(model, tag, 4, 0, 1, -1), DVR_ERR_RANGE);
  CHECK_CODE(write_fill(model, tag, 1, 0x60, 1, -1), 0);
  CHECK(dvr_core_slot_busy(model, tag), "retired with field 1 open");
  CHECK_CODE(write_fill(model, tag, 3, 0x70, 1, -1), 0);
  CHECK_CODE(dvr_core_commit(model, tag), 0);
  CHECK(!dvr_core_slot_busy(model, tag), "both fields closed, slot held");
  expect_peek(model, 8, 0, 3, 0x10 + 3, 1, __LINE__);
  expect_peek(model, 8, 1, 3, 0x60 + 3, 1, __LINE__);
  expect_peek(model, 9, 0, 3, 0x30 + 3, 1, __LINE__);
  expect_peek(model, 9, 1, 3, 0x70 + 3, 1, __LINE__);

  /* nf 3 at EMUL 1/2: one register a field, the upper group of each closed */
  request = plain(model, 0, 7, 16);
  add_dest(&request, 16, 0);
  segment_request(&request, 3);
  tag = issue(model, &request);
  for (field = 0; field < 3; field++) {
    CHECK_CODE(write_fill(model, tag, field * 2 + 1, 0, 1, -1),
               field < 2 ? DVR_ERR_CLOSED : DVR_ERR_RANGE);
    CHECK_CODE(write_fill(model, tag, field * 2, 0x20 + field, 1, -1), 0);
  }
  CHECK_CODE(dvr_core_commit(model, tag), 0);
  for (field = 0; field < 3; field++) {
    expect_peek(model, 16 + field, 0, 5, 0x20 + field + 5, 1, __LINE__);
    expect_peek(model, 16 + field, 1, 5, seeded(model, 16 + field, 1, 5), 1,
                __LINE__);
  }

  /* nf 2 at EMUL 4: fields v24 to v27 and v28 to v31 */
  request = plain(model, 0, 2, 128);
  add_dest(&request, 24, 0);
  segment_request(&request, 2);
  CHECK(dvr_core_undo_need_fields(model, 24, 0, 7, 2, 8) == 4,
        "EMUL 4 fields need %d entries",
        dvr_core_undo_need_fields(model, 24, 0, 7, 2, 8));
  tag = issue(model, &request);
  for (group = 0; group < 16; group++) {
    CHECK_CODE(write_fill(model, tag, group, group * 16, 1, -1), 0);
  }
  CHECK_CODE(write_fill(model, tag, 16, 0, 1, -1), DVR_ERR_RANGE);
  CHECK_CODE(dvr_core_commit(model, tag), 0);
  expect_fields(model, 24, 2, 4, 8, 0, __LINE__);

  /* vs3 of nf 3 is read segment-first */
  request = plain(model, 0, 0, 32);
  add_source(&request, 2, 8, 0);
  segment_request(&request, 3);
  reader = issue(model, &request);
  CHECK_CODE(dvr_core_read(model, reader, 2, 1, data, flags), DVR_ERR_ORDER);
  for (step = 0; step < 6; step++) {
    CHECK(dvr_core_next_group(model, reader, 2) == order[step],
          "next group %d at step %d", dvr_core_next_group(model, reader, 2),
          step);
    if (step == 2) {
      CHECK_CODE(dvr_core_read(model, reader, 2, 1, data, flags),
                 DVR_ERR_ORDER);
    }
    CHECK_CODE(dvr_core_read(model, reader, 2, order[step], data, flags), 0);
    seen[order[step]] = data[3];
  }
  CHECK(seen[0] == 0x13 && seen[1] == 0x63 && seen[2] == 0x33 &&
            seen[3] == 0x73 && seen[4] == seeded(model, 10, 0, 3) &&
            seen[5] == seeded(model, 10, 1, 3),
        "segment reads saw %02x %02x %02x %02x %02x %02x", seen[0], seen[1],
        seen[2], seen[3], seen[4], seen[5]);
  CHECK(dvr_core_next_group(model, reader, 2) == -1, "read to its end");
  CHECK_CODE(dvr_core_read(model, reader, 2, 5, data, flags), DVR_ERR_RANGE);
  CHECK_CODE(dvr_core_read(model, reader, 2, 6, data, flags), DVR_ERR_RANGE);
  CHECK_CODE(dvr_core_commit(model, reader), 0);
  CHECK(!dvr_core_slot_busy(model, reader), "store left in flight");

  /* RAW and WAR on every field */
  request = plain(model, 0, 0, 32);
  add_dest(&request, 8, 0);
  segment_request(&request, 2);
  writer = issue(model, &request);
  request = plain(model, 0, 0, 32);
  add_source(&request, 1, 9, 0);
  reader = issue(model, &request);
  CHECK_CODE(write_fill(model, writer, 2, 0x40, 1, 0), 0);
  CHECK_CODE(dvr_core_read(model, reader, 1, 0, data, flags), 0);
  CHECK(dvr_core_errors(model) == 0, "closed field flagged");
  CHECK(data[0] == 0x40, "reader missed field 1");
  CHECK_CODE(dvr_core_read(model, reader, 1, 1, data, flags), 0);
  CHECK(dvr_core_errors(model) == 1, "RAW on field 1 not flagged");
  CHECK_CODE(dvr_core_kill(model, writer, 0, 0), 0);
  /* WAR holds every group of vs3 from g of its next group on */
  request = plain(model, 0, 0, 32);
  add_source(&request, 2, 8, 0);
  segment_request(&request, 2);
  reader = issue(model, &request);
  request = plain(model, 0, 0, 32);
  add_dest(&request, 8, 0);
  writer = issue(model, &request);
  request = plain(model, 0, 0, 32);
  add_dest(&request, 9, 0);
  tag = issue(model, &request);
  CHECK_CODE(dvr_core_read(model, reader, 2, 0, data, flags), 0);
  CHECK_CODE(dvr_core_read(model, reader, 2, 2, data, flags), 0);
  CHECK_CODE(write_fill(model, writer, 0, 0, 1, 0), 0);
  CHECK(dvr_core_errors(model) == 1, "write below the next group flagged");
  CHECK_CODE(write_fill(model, writer, 1, 0, 1, 0), 0);
  CHECK(dvr_core_errors(model) == 2, "WAR on field 0 not flagged");
  CHECK_CODE(write_fill(model, tag, 0, 0, 1, 0), 0);
  CHECK(dvr_core_errors(model) == 3, "WAR on a read group of field 1 not flagged");
  CHECK_CODE(dvr_core_read(model, reader, 2, 1, data, flags), 0);
  CHECK_CODE(dvr_core_read(model, reader, 2, 3, data, flags), 0);
  CHECK_CODE(write_fill(model, tag, 1, 0, 1, 0), 0);
  CHECK(dvr_core_errors(model) == 3, "write after the last read flagged");
  CHECK_CODE(dvr_core_kill(model, reader, 0, 0), 0);

  /* a fault at segment 5 keeps segments 0 to 4 of both fields */
  request = plain(model, 2, 0, 8);
  add_dest(&request, 12, 2);
  segment_request(&request, 2);
  seed(model, 12, 1);
  request.tag = dvr_core_expected_tag(model);
  tag = issue(model, &request);
  for (group = 0; group < 4; group++) {
    CHECK_CODE(write_fill(model, tag, group, 0x40 + group * 16, 1, -1), 0);
  }
  CHECK_CODE(dvr_core_kill(model, tag, 1, 8), DVR_ERR_KILL);
  CHECK_CODE(dvr_core_kill(model, tag, 1, 5), 0);
  for (field = 0; field < 2; field++) {
    for (byte = 0; byte < 16; byte++) {
      int high = 0x40 + (field * 2 + 1) * 16 + byte;
      expect_peek(model, 12 + field, 0, byte, 0x40 + field * 32 + byte, 1,
                  __LINE__);
      expect_peek(model, 12 + field, 1, byte,
                  byte < 4 ? high : seeded(model, 12 + field, 1, byte), 1,
                  __LINE__);
    }
  }
  CHECK(dvr_core_in_flight(model) == 0, "faulted segment load in flight");
  CHECK(dvr_core_undo_live(model) == 0, "live entries after the fault");

  /* REFUSALS */
  request = plain(model, 0, 1, 64);
  add_dest(&request, 8, 0);
  segment_request(&request, 5);
  refuse(model, &request, DVR_ERR_EMUL, __LINE__);
  request = plain(model, 0, 1, 64);
  add_dest(&request, 9, 0);
  segment_request(&request, 2);
  refuse(model, &request, DVR_ERR_ALIGN, __LINE__);
  request = plain(model, 0, 0, 32);
  add_dest(&request, 28, 0);
  segment_request(&request, 5);
  refuse(model, &request, DVR_ERR_ALIGN, __LINE__);
  request = plain(model, 0, 0, 32);
  add_dest(&request, 8, 0);
  add_source(&request, 2, 16, 0);
  segment_request(&request, 2);
  refuse(model, &request, DVR_ERR_OPERAND, __LINE__);
  request = plain(model, 0, 1, 64);
  add_dest(&request, 9, 0);
  add_source(&request, 2, 16, 0);
  segment_request(&request, 2);
  refuse(model, &request, DVR_ERR_ALIGN, __LINE__);
  request = plain(model, 0, 0, 32);
  add_source(&request, 2, 16, 0);
  request.src_xlane = 4;
  segment_request(&request, 2);
  refuse(model, &request, DVR_ERR_OPERAND, __LINE__);
  request = plain(model, 0, 0, 32);
  add_dest(&request, 30, 0);
  request.vd_elem0 = 1;
  segment_request(&request, 3);
  refuse(model, &request, DVR_ERR_ALIGN, __LINE__);
  request = plain(model, 0, 0, 32);
  add_dest(&request, 25, 4);
  segment_request(&request, 8);
  refuse(model, &request, DVR_ERR_ALIGN, __LINE__);
  request = plain(model, 0, 0, 32);
  add_source(&request, 2, 30, 0);
  segment_request(&request, 3);
  refuse(model, &request, DVR_ERR_ALIGN, __LINE__);

  /* nf 8 at EMUL 1 from v24 fits, and nf 1 keeps vd and vs3 */
  request = plain(model, 0, 0, 32);
  add_dest(&request, 24, 0);
  segment_request(&request, 8);
  tag = issue(model, &request);
  CHECK_CODE(dvr_core_kill(model, tag, 0, 0), 0);
  request = plain(model, 0, 0, 32);
  add_dest(&request, 8, 0);
  add_source(&request, 2, 8, 0);
  tag = issue(model, &request);
  CHECK_CODE(dvr_core_kill(model, tag, 0, 0), 0);
  CHECK(dvr_core_errors(model) == 3, "unexpected ordering errors");
  dvr_core_free(model);
}

/* Only an instruction issued with the load flag takes load returns */
static void test_load_flag(void) {
  dvr_core *model = make(&config_small);
  dvr_issue_request request;
  int writer;

  request = plain(model, 0, 0, 32);
  add_dest(&request, 12, 0);
  request.ld = 0;
  writer = issue(model, &request);
  CHECK_CODE(write_fill(model, writer, 0, 0x40, 1, -1), DVR_ERR_OPERAND);
  CHECK_CODE(write_fill(model, writer, 0, 0x40, 1, 0), 0);
  CHECK_CODE(write_fill(model, writer, 1, 0x48, 1, 1), 0);
  CHECK_CODE(dvr_core_commit(model, writer), 0);
  CHECK(dvr_core_in_flight(model) == 0, "writer without the load flag not retired");
  dvr_core_free(model);
}

int main(void) {
  test_config();
  test_body();
  test_enables();
  test_issue();
  test_protocol();
  test_order();
  test_hazards();
  test_kill();
  test_undo_refusal();
  test_undo_counts();
  test_reset();
  test_stage();
  test_xlane();
  test_xlane_empty();
  test_window();
  test_segments();
  test_load_flag();

  if (failures > 0) {
    fprintf(stderr, "%d of %d checks failed\n", failures, checks);
    return 1;
  }
  printf("%d checks\n", checks);
  printf("PASS model\n");
  return 0;
}

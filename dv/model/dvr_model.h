#ifndef DVR_MODEL_H
#define DVR_MODEL_H

#include <stdint.h>
#include <stdio.h>

#ifdef __cplusplus
extern "C" {
#endif

/* WIDEST BUILD */
#define DVR_MAX_DLEN 1024
#define DVR_MAX_DBYTES (DVR_MAX_DLEN / 8)
#define DVR_MAX_ENABLE_BYTES (DVR_MAX_DBYTES / 8)

/* ERROR CODES */
#define DVR_ERR_NONE 0
#define DVR_ERR_VILL 1
#define DVR_ERR_SEW 2
#define DVR_ERR_EMUL 3
#define DVR_ERR_ALIGN 4
#define DVR_ERR_VL 5
#define DVR_ERR_TAG 6
#define DVR_ERR_NONSPEC 7
#define DVR_ERR_UNDO 8
#define DVR_ERR_NOTAG 9
#define DVR_ERR_OPERAND 10
#define DVR_ERR_RANGE 11
#define DVR_ERR_ORDER 12
#define DVR_ERR_CLOSED 13
#define DVR_ERR_KILL 14
#define DVR_ERR_COMMIT 15

/* Returned instead of a code when the caller itself broke a rule. */
#define DVR_SLOT_BUSY (-1)    /* issue while the expected tag is still held */
#define DVR_NOT_READY (-2)    /* model missing or built with a bad config */

/* OPERANDS */
#define DVR_OPND_VS1 0
#define DVR_OPND_VS2 1
#define DVR_OPND_VS3 2
#define DVR_OPND_MASK 3
#define DVR_OPND_DEST 4       /* only for dvr_core_body */

/* EEW CODES */
#define DVR_EEW_1 4

#define DVR_TAGS 8
#define DVR_MAX_SUBLOGS 16

/* A reset turns unknown every byte folded this many cycles before it. */
#define DVR_SETTLE_CYCLES 256

typedef struct {
  int vlen;
  int lanes;
  int banks;
  int elen;
  int nr;
  int nw;
  int undo_depth;
  int nregs;
} dvr_config;

typedef struct {
  int tag;
  int spec;
  int vsew;
  int vlmul;
  int vill;
  int vl;
  int vstart;
  int vm;
  int src_en;          /* bit o declares source o */
  int src_reg[3];
  int src_eew[3];
  int src_xlane;       /* bit o: source o is cross-lane */
  int src_elem0;       /* bit o: source o is element 0 only */
  int vd_en;
  int vd_reg;
  int vd_eew;
  int vd_elem0;
  int nf;              /* fields less one, for the destination and vs3 */
  int ld;              /* the destination is written through the load port */
} dvr_issue_request;

typedef struct dvr_core dvr_core;

/* SETUP */
const char *dvr_core_config_error(const dvr_config *config);
dvr_core *dvr_core_new(const dvr_config *config);
void dvr_core_free(dvr_core *model);
void dvr_core_set_log(dvr_core *model, FILE *log);
void dvr_core_reset(dvr_core *model);
void dvr_core_cycle(dvr_core *model, int kill_ready);

/* DERIVED VALUES */
int dvr_core_dlen(const dvr_core *model);
int dvr_core_dbytes(const dvr_core *model);
int dvr_core_wpr(const dvr_core *model);
int dvr_core_ngrp(const dvr_core *model);

/* INSTRUCTION FLOW */
int dvr_core_issue(dvr_core *model, const dvr_issue_request *request);
int dvr_core_expected_tag(const dvr_core *model);
int dvr_core_read(dvr_core *model, int tag, int opnd, int group,
                  uint8_t data[DVR_MAX_DBYTES], uint8_t known[DVR_MAX_DBYTES]);
int dvr_core_write(dvr_core *model, int tag, int group,
                   const uint8_t data[DVR_MAX_DBYTES],
                   const uint8_t elem_en[DVR_MAX_ENABLE_BYTES], int last,
                   int port);
int dvr_core_write_code(const dvr_core *model, int tag, int group);
void dvr_core_write_lost(dvr_core *model, int tag, int group,
                         const uint8_t elem_en[DVR_MAX_ENABLE_BYTES]);
int dvr_core_commit(dvr_core *model, int tag);
int dvr_core_kill(dvr_core *model, int tag, int fault, int index);
int dvr_core_xlane(dvr_core *model, int tag, int opnd, int index, int last,
                   uint8_t data[DVR_MAX_DBYTES], uint8_t known[DVR_MAX_DBYTES]);
/* Program-order window at an element of any declared operand. The
   cross-lane flag and the release are not checked, and nothing changes. */
int dvr_core_window(const dvr_core *model, int tag, int opnd, int index,
                    uint8_t data[DVR_MAX_DBYTES],
                    uint8_t known[DVR_MAX_DBYTES]);

/* STATE */
void dvr_core_peek(const dvr_core *model, int reg_num, int group,
                   uint8_t data[DVR_MAX_DBYTES], uint8_t known[DVR_MAX_DBYTES]);
int dvr_core_body(const dvr_core *model, int tag, int opnd, int *first,
                  int *last);
/* Next group of a read-port operand, -1 when it is read to its end */
int dvr_core_next_group(const dvr_core *model, int tag, int opnd);
int dvr_core_in_flight(const dvr_core *model);
int dvr_core_errors(const dvr_core *model);
int dvr_core_slot_busy(const dvr_core *model, int tag);

/* UNDO LOG */
int dvr_core_undo_sublogs(const dvr_core *model);
int dvr_core_undo_sub_depth(const dvr_core *model);
int dvr_core_undo_free(const dvr_core *model, int sub);
int dvr_core_undo_live(const dvr_core *model);
int dvr_core_undo_need(const dvr_core *model, int reg, int first, int last);
/* The same over every field of a segment operand, fields groups_per_field
   apart */
int dvr_core_undo_need_fields(const dvr_core *model, int reg, int first,
                              int last, int fields, int groups_per_field);

#ifdef __cplusplus
}
#endif

#endif

// Reference model imports, shared by every testbench that checks against it.
// Data buses are passed at the widest build (DLEN 1,024 bits); bits above
// the build's DLEN are zero.

localparam int MODEL_DLEN = 1024;
localparam int MODEL_DBYTES = MODEL_DLEN / 8;

// CONFIGURATION
import "DPI-C" function void dvr_model_init(
  input int vlen,
  input int lanes,
  input int banks,
  input int elen,
  input int nr,
  input int nw,
  input int undo_depth,
  input int nregs
);

// RESET AND CLOCK
// Called in every cycle that rst_n is sampled low. In-flight instructions
// are dropped and every byte they wrote becomes unknown, as do bytes still
// being restored and bytes retired within the last 256 model cycles.
import "DPI-C" function void dvr_model_reset();

// Called once per cycle with rst_n high, after the other calls of that
// cycle. A cycle with s_kill_ready high and no kill ends the restore drain.
import "DPI-C" function void dvr_model_cycle(input int kill_ready);

// ISSUE
// Called at an issue handshake, with nf as s_iss_nf carries it (fields less
// one). Returns the expected error code, 0 when the instruction is
// accepted. The expected tag is consumed either way.
// Returns -1, and changes nothing, when the model still holds the expected
// tag, which is a testbench bug. Every function returns -2 when the model
// was not configured.
import "DPI-C" function int dvr_model_issue(
  input int tag,
  input int spec,
  input int vsew,
  input int vlmul,
  input int vill,
  input int vl,
  input int vstart,
  input int vm,
  input int src_en,
  input int src_reg0,
  input int src_reg1,
  input int src_reg2,
  input int src_eew0,
  input int src_eew1,
  input int src_eew2,
  input int src_xlane,
  input int src_elem0,
  input int vd_en,
  input int vd_reg,
  input int vd_eew,
  input int vd_elem0,
  input int nf,
  input int ld
);
import "DPI-C" function int dvr_model_expected_tag();

// READ
// Called at a read grant. Returns the expected error code, and the program
// order value of the group with a mask of the bytes whose value is known.
// A refused read gives zero data with every byte of DLEN known.
import "DPI-C" function int dvr_model_read(
  input int tag,
  input int opnd,
  input int group,
  output bit [MODEL_DLEN-1:0] data,
  output bit [MODEL_DBYTES-1:0] known
);

// WRITE
// Called when a write-port write is accepted into a bank queue, and at a
// load-port handshake (port -1). Returns the expected error code.
import "DPI-C" function int dvr_model_write(
  input int tag,
  input int group,
  input bit [MODEL_DLEN-1:0] data,
  input bit [MODEL_DBYTES-1:0] elem_en,
  input int last,
  input int port
);
// The code a write of the tag and group would get now. Nothing changes.
import "DPI-C" function int dvr_model_write_code(
  input int tag,
  input int group
);
// A write left in a port stage at a reset: the bytes it enables become
// unknown. Call it before the first reset cycle.
import "DPI-C" function void dvr_model_write_lost(
  input int tag,
  input int group,
  input bit [MODEL_DBYTES-1:0] elem_en
);
// Next group of a read-port operand, -1 when read to its end or not declared.
import "DPI-C" function int dvr_model_next_group(
  input int tag,
  input int opnd
);

// COMMIT AND KILL
// In one cycle, call the reads and cross-lane requests first, then the
// writes, the issue, the kill and the commit last. A fault counts a commit
// of the next older tag in its cycle, so that commit goes before the kill.
import "DPI-C" function int dvr_model_commit(input int tag);
import "DPI-C" function int dvr_model_kill(
  input int tag,
  input int fault,
  input int index
);

// CROSS-LANE
import "DPI-C" function int dvr_model_xlane(
  input int tag,
  input int opnd,
  input int index,
  input int last,
  output bit [MODEL_DLEN-1:0] data,
  output bit [MODEL_DBYTES-1:0] known
);

// STATE
// Architectural value of group g of register r: every instruction that is
// committed and complete, with the known mask.
import "DPI-C" function void dvr_model_peek(
  input int reg_num,
  input int group,
  output bit [MODEL_DLEN-1:0] data,
  output bit [MODEL_DBYTES-1:0] known
);
import "DPI-C" function int dvr_model_in_flight();
import "DPI-C" function int dvr_model_errors();
// 1 while the model holds the slot of the tag.
import "DPI-C" function int dvr_model_slot_busy(input int tag);

// UNDO LOG
// Free entries of sub-log s: its depth less the exact body counts reserved
// by open speculative tags. Live entries: (tag, group) pairs that open
// speculative tags wrote with at least one byte, the same in every lane.
import "DPI-C" function int dvr_model_undo_free(input int sub);
import "DPI-C" function int dvr_model_undo_live();

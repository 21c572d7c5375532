// WAW and WAR flags of the load transfer buffer entries, registered a cycle ahead of the bank pick.

// The shared header and parameter list carry constants this unit does not use.
/* verilator lint_off UNUSEDPARAM */
module dvr_tbflag #(
    parameter integer VLEN = 256,
    parameter integer LANES = 2,
    parameter integer BANKS = 4,
    parameter integer ELEN = 64,
    parameter integer NR = 5,
    parameter integer NW = 2,
    parameter integer UNDO_DEPTH = 32,
    parameter integer NREGS = 32
) (
    clk,
    rst_n,
    tb_valid,
    tb_alloc,
    tb_tag,
    tb_group,
    tb_leave,
    push_tag,
    push_group,
    valid,
    older,
    vd_base,
    closed,
    op_en,
    op_base,
    op_ptr,
    op_hi,
    write_hold,
    drain_hold,
    tb_word,
    tb_clear
);
  `include "dvr_defs.vh"

  localparam integer PTR_W = GRP_W + 1;
  localparam integer NOPS = NSLOT * NOPND;

  input clk;
  input rst_n;

  // ENTRIES
  input [TB_DEPTH-1:0] tb_valid;
  input [TB_DEPTH-1:0] tb_alloc;
  input [TB_DEPTH*TAG_W-1:0] tb_tag;
  input [TB_DEPTH*GRP_W-1:0] tb_group;
  input [TB_DEPTH-1:0] tb_leave;

  // RETURN TAKEN THIS CYCLE
  input [TAG_W-1:0] push_tag;
  input [GRP_W-1:0] push_group;

  // SLOT STATE
  input [NSLOT-1:0] valid;
  input [NSLOT*NSLOT-1:0] older;  // row t: valid slots older than tag t
  input [NSLOT*REG_W-1:0] vd_base;
  input [NSLOT*NGRP-1:0] closed;
  input [NOPS-1:0] op_en;
  input [NOPS*REG_W-1:0] op_base;
  input [NOPS*PTR_W-1:0] op_ptr;
  input [NOPS*PTR_W-1:0] op_hi;

  // ROLLBACK HOLDS
  input write_hold;
  input [NSLOT-1:0] drain_hold;

  // FLAGS
  output [TB_DEPTH*WORD_W-1:0] tb_word;
  output [TB_DEPTH-1:0] tb_clear;

  reg [TB_DEPTH-1:0] tb_clear_reg;
  wire [TB_DEPTH-1:0] tb_clear_next;

  // A return taken this cycle gets its flag from the same check, so it can
  // leave in the next cycle. The check is made for every tag from the group
  // and the slot flops, and the load port's tag only picks the result, which
  // keeps the tag's decode and base mux off the adders and compares.
  wire [NSLOT-1:0] push_clear_tag;

  genvar gt;
  generate
    for (gt = 0; gt < NSLOT; gt = gt + 1) begin : g_push
      wire [WORD_W-1:0] word;
      wire waw;
      wire war;
      /* verilator lint_off UNUSEDSIGNAL */
      wire [BANK_W-1:0] bank;
      wire [ROW_W-1:0] row;
      /* verilator lint_on UNUSEDSIGNAL */

      dvr_map #(
          .VLEN(VLEN),
          .LANES(LANES),
          .BANKS(BANKS),
          .ELEN(ELEN),
          .NR(NR),
          .NW(NW),
          .UNDO_DEPTH(UNDO_DEPTH),
          .NREGS(NREGS)
      ) u_map (
          .base_reg(vd_base[gt*REG_W+:REG_W]),
          .group(push_group),
          .word(word),
          .bank(bank),
          .row(row)
      );

      dvr_hazard #(
          .VLEN(VLEN),
          .LANES(LANES),
          .BANKS(BANKS),
          .ELEN(ELEN),
          .NR(NR),
          .NW(NW),
          .UNDO_DEPTH(UNDO_DEPTH),
          .NREGS(NREGS)
      ) u_hazard (
          .word(word),
          .older(older[gt*NSLOT+:NSLOT]),
          .vd_base(vd_base),
          .closed(closed),
          .op_en(op_en),
          .op_base(op_base),
          .op_ptr(op_ptr),
          .op_hi(op_hi),
          .dest_hit(waw),
          .read_hit(war)
      );

      assign push_clear_tag[gt] = valid[gt] & ~waw & ~war & ~drain_hold[gt];
    end
  endgenerate

  wire push_clear = push_clear_tag[push_tag];

  genvar ge;
  generate
    for (ge = 0; ge < TB_DEPTH; ge = ge + 1) begin : g_entry
      wire [TAG_W-1:0] tag = tb_tag[ge*TAG_W+:TAG_W];
      wire [GRP_W-1:0] group = tb_group[ge*GRP_W+:GRP_W];
      wire waw;
      wire war;
      // The buffer took the bank and row at the load handshake.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [BANK_W-1:0] bank;
      wire [ROW_W-1:0] row;
      /* verilator lint_on UNUSEDSIGNAL */

      dvr_map #(
          .VLEN(VLEN),
          .LANES(LANES),
          .BANKS(BANKS),
          .ELEN(ELEN),
          .NR(NR),
          .NW(NW),
          .UNDO_DEPTH(UNDO_DEPTH),
          .NREGS(NREGS)
      ) u_map (
          .base_reg(vd_base[tag*REG_W+:REG_W]),
          .group(group),
          .word(tb_word[ge*WORD_W+:WORD_W]),
          .bank(bank),
          .row(row)
      );

      dvr_hazard #(
          .VLEN(VLEN),
          .LANES(LANES),
          .BANKS(BANKS),
          .ELEN(ELEN),
          .NR(NR),
          .NW(NW),
          .UNDO_DEPTH(UNDO_DEPTH),
          .NREGS(NREGS)
      ) u_hazard (
          .word(tb_word[ge*WORD_W+:WORD_W]),
          .older(older[tag*NSLOT+:NSLOT]),
          .vd_base(vd_base),
          .closed(closed),
          .op_en(op_en),
          .op_base(op_base),
          .op_ptr(op_ptr),
          .op_hi(op_hi),
          .dest_hit(waw),
          .read_hit(war)
      );

      // Hazards against older slots only ever clear, so a flag taken a
      // cycle early still holds when the entry leaves. The slot is not
      // checked, because a faulting tag's kept entries stay after its slot
      // is freed and must still leave. The drain hold of a tag is only ever
      // set when the tag has no entry here, so it can be read a cycle
      // early too.
      assign tb_clear_next[ge] = ~write_hold & (tb_alloc[ge] ? push_clear :
          (tb_valid[ge] & ~tb_leave[ge] & ~waw & ~war & ~drain_hold[tag]));
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      tb_clear_reg <= {TB_DEPTH{1'b0}};
    end else begin
      tb_clear_reg <= tb_clear_next;
    end
  end

  assign tb_clear = tb_clear_reg;

endmodule

module tb #(
    parameter int VLEN = 256,
    parameter int LANES = 2,
    parameter int BANKS = 4,
    parameter int ELEN = 64,
    parameter int NR = 5,
    parameter int NW = 2,
    parameter int UNDO_DEPTH = 32,
    parameter int NREGS = 32
);

  // GEOMETRY
  localparam int DLEN = 64 * LANES;
  localparam int WPR = VLEN / DLEN;
  localparam int NGRP = 8 * WPR;
  localparam int REG_W = $clog2(NREGS);
  localparam int GRP_W = $clog2(NGRP);
  localparam int VL_W = $clog2(VLEN) + 1;
  localparam int VL_MAX_CODE = (1 << VL_W) - 1;
  localparam int NPOINT = 8;
  localparam int WATCHDOG = 4 * 7 * 8 * 4 * (2 * NREGS + NPOINT * NPOINT) + 100;

  logic clk = 1'b0;
  logic [2:0] vsew;
  logic [2:0] vlmul;
  logic [VL_W-1:0] vl;
  logic [VL_W-1:0] vstart;
  logic [2:0] eew;
  logic elem0;
  logic is_dest;
  logic [REG_W-1:0] base_reg;
  logic [2:0] fields;
  logic err_sew;
  logic err_emul;
  logic err_align;
  logic [GRP_W:0] body_lo;
  logic [GRP_W:0] body_hi;
  logic [GRP_W:0] field_step;
  logic [GRP_W-1:0] field_mask;
  logic [GRP_W:0] span_hi;

  int errors = 0;
  int checks = 0;
  int nonempty = 0;
  int clamped = 0;
  int align_hits = 0;
  int segment_hits = 0;
  int span_hits = 0;

  always #5 clk = ~clk;

  dvr_body #(
      .VLEN(VLEN),
      .LANES(LANES),
      .BANKS(BANKS),
      .ELEN(ELEN),
      .NR(NR),
      .NW(NW),
      .UNDO_DEPTH(UNDO_DEPTH),
      .NREGS(NREGS)
  ) dut (
      .vsew(vsew),
      .vlmul(vlmul),
      .vl(vl),
      .vstart(vstart),
      .eew(eew),
      .elem0(elem0),
      .is_dest(is_dest),
      .base_reg(base_reg),
      .fields(fields),
      .err_sew(err_sew),
      .err_emul(err_emul),
      .err_align(err_align),
      .body_lo(body_lo),
      .body_hi(body_hi),
      .field_step(field_step),
      .field_mask(field_mask),
      .span_hi(span_hi)
  );

  // REFERENCE
  // LMUL is kept in eighths, so LMUL 1/8 is 1 and LMUL 8 is 64.
  function automatic int lmul_eighths(input int code);
    case (code)
      0: return 8;
      1: return 16;
      2: return 32;
      3: return 64;
      5: return 1;
      6: return 2;
      7: return 4;
      default: return 0;
    endcase
  endfunction

  typedef struct {
    bit err_sew;
    bit err_emul;
    bit err_align;
    int lo;
    int hi;
    int step;
    int mask;
    int span;
  } result_t;

  function automatic result_t reference(input int sew_code, input int lmul_code, input int vl_v,
                                        input int vstart_v, input int eew_code, input bit elem0_v,
                                        input bit dest_v, input int base, input int nf);
    result_t res;
    int sew = 8 << sew_code;
    int lmul8 = lmul_eighths(lmul_code);
    bit reserved = (eew_code >= 5);
    bit mask = (eew_code == 4);
    int eew_bits = mask ? 1 : (reserved ? 0 : (8 << eew_code));
    bit ordinary = !elem0_v && !reserved && !mask;
    int emul_regs;
    bit emul_bad;
    res.err_sew = reserved || (eew_bits > ELEN);
    emul_bad = ordinary && ((lmul8 * eew_bits < sew) || (lmul8 * eew_bits > 64 * sew));
    // A field of the mask layout, element 0 or a bad EMUL takes one register.
    emul_regs = (ordinary && !emul_bad && lmul8 * eew_bits > 8 * sew) ?
        lmul8 * eew_bits / (8 * sew) : 1;
    res.err_emul = emul_bad || (nf * emul_regs > 8);
    res.err_align = !emul_bad &&
        ((base % emul_regs != 0) || (base + nf * emul_regs > NREGS));
    res.lo = 0;
    res.hi = 0;
    if (elem0_v) begin
      res.hi = (dest_v && !(vstart_v < vl_v)) ? 0 : 1;
    end else if (!reserved && vstart_v < vl_v) begin
      res.lo = (vstart_v * eew_bits) / DLEN;
      res.hi = (vl_v * eew_bits + DLEN - 1) / DLEN;
      if (res.lo > NGRP) res.lo = NGRP;
      if (res.hi > NGRP) res.hi = NGRP;
    end
    res.step = emul_regs * WPR;
    res.mask = (nf == 1) ? NGRP - 1 : res.step - 1;
    res.span = res.hi;
    if (res.lo < res.hi) res.span = (nf - 1) * res.step + res.hi;
    if (res.span > NGRP) res.span = NGRP;
    return res;
  endfunction

  // WATCHDOG
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $error("watchdog expired after %0d cycles", WATCHDOG);
    $fatal(1, "tb_body timed out");
  end

  task automatic apply(input int sew_code, input int lmul_code, input int vl_v, input int vstart_v,
                       input int eew_code, input bit elem0_v, input bit dest_v, input int base,
                       input int nf = 1);
    result_t exp;
    vsew = 3'(sew_code);
    vlmul = 3'(lmul_code);
    vl = VL_W'(vl_v);
    vstart = VL_W'(vstart_v);
    eew = 3'(eew_code);
    elem0 = elem0_v;
    is_dest = dest_v;
    base_reg = REG_W'(base);
    fields = 3'(nf - 1);
    #1;
    exp = reference(sew_code, lmul_code, vl_v, vstart_v, eew_code, elem0_v, dest_v, base, nf);
    checks++;
    if (exp.lo < exp.hi) nonempty++;
    if (exp.hi == NGRP && !elem0_v && eew_code < 4 && (vl_v * (8 << eew_code)) > NGRP * DLEN)
      clamped++;
    if (exp.err_align) align_hits++;
    if (nf > 1 && !exp.err_emul && !exp.err_align && exp.lo < exp.hi) segment_hits++;
    if (nf > 1 && (exp.err_emul || exp.err_align)) span_hits++;
    if (err_sew !== exp.err_sew || err_emul !== exp.err_emul || err_align !== exp.err_align ||
        int'(body_lo) != exp.lo || int'(body_hi) != exp.hi || int'(field_step) != exp.step ||
        int'(field_mask) != exp.mask || int'(span_hi) != exp.span) begin
      errors++;
      if (errors <= 20) begin
        $error("vsew %0d vlmul %0d vl %0d vstart %0d eew %0d elem0 %0d dest %0d v%0d nf %0d: %s",
               sew_code, lmul_code, vl_v, vstart_v, eew_code, elem0_v, dest_v, base, nf,
               $sformatf("got %b%b%b [%0d,%0d) %0d %0d %0d expected %b%b%b [%0d,%0d) %0d %0d %0d",
                         err_sew, err_emul, err_align, body_lo, body_hi, field_step, field_mask,
                         span_hi, exp.err_sew, exp.err_emul, exp.err_align, exp.lo, exp.hi,
                         exp.step, exp.mask, exp.span));
      end
    end
    @(posedge clk);
  endtask

  function automatic int clip(input int value);
    if (value < 0) return 0;
    if (value > VL_MAX_CODE) return VL_MAX_CODE;
    return value;
  endfunction

  initial begin
    int vlmax;
    int v;
    int vls[NPOINT];
    int vstarts[NPOINT];
    for (int s = 0; s < 4; s++) begin
      if ((8 << s) > ELEN) continue;
      for (int l = 0; l < 8; l++) begin
        if (l == 4) continue;
        vlmax = lmul_eighths(l) * VLEN / (8 * (8 << s));
        for (int e = 0; e < 8; e++) begin
          for (int k = 0; k < 4; k++) begin
            // ALIGNMENT, EVERY BASE
            for (int r = 0; r < NREGS; r++) begin
              apply(s, l, clip($urandom_range(vlmax)), 0, e, k[0], k[1], r);
              apply(s, l, clip($urandom_range(vlmax)), 0, e, k[0], k[1], r, $urandom_range(8, 2));
            end

            // VL AND VSTART CORNERS
            vls = '{
                0,
                1,
                vlmax,
                vlmax - 1,
                $urandom_range(vlmax),
                $urandom_range(vlmax),
                $urandom_range(VL_MAX_CODE),
                VL_MAX_CODE
            };
            foreach (vls[i]) begin
              v = clip(vls[i]);
              vstarts = '{
                  0,
                  1,
                  v - 1,
                  v,
                  $urandom_range(v),
                  $urandom_range(VL_MAX_CODE, v),
                  vlmax - 1,
                  $urandom_range(VL_MAX_CODE)
              };
              foreach (vstarts[j]) begin
                apply(s, l, v, clip(vstarts[j]), e, k[0], k[1], $urandom_range(NREGS - 1));
              end
            end
          end
        end
      end
    end

    $display("checks %0d, non-empty %0d, clamped %0d, misaligned %0d, segments %0d, %s %0d",
             checks, nonempty, clamped, align_hits, segment_hits, "segments refused", span_hits);
    if (nonempty == 0 || clamped == 0 || align_hits == 0 || segment_hits == 0 || span_hits == 0) begin
      $error("corner cases not reached");
      errors++;
    end
    if (errors != 0) begin
      $error("%0d mismatches", errors);
      $fatal(1, "tb_body failed");
    end
    $display("PASS body");
    $finish;
  end

endmodule

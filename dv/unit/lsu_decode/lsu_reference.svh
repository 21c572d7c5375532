  function automatic int width_bits(logic [2:0] width);
    case (width)
      3'b000:  return 8;
      3'b101:  return 16;
      3'b110:  return 32;
      3'b111:  return 64;
      default: return 0;
    endcase
  endfunction

  function automatic int eew_code(int bits);
    case (bits)
      8: return 0;
      16: return 1;
      32: return 2;
      default: return 3;
    endcase
  endfunction

  // LMUL x 8, or 0 for the reserved code
  function automatic int lmul_eighths(logic [2:0] vlmul);
    case (vlmul)
      3'b000:  return 8;
      3'b001:  return 16;
      3'b010:  return 32;
      3'b011:  return 64;
      3'b101:  return 1;
      3'b110:  return 2;
      3'b111:  return 4;
      default: return 0;
    endcase
  endfunction

  function automatic int log2_of(int value);
    int n = 0;
    while ((1 << n) < value) n++;
    return n;
  endfunction

  function automatic logic [2:0] emul_field(int eighths);
    return 3'(log2_of(eighths) - 3);
  endfunction

  function automatic expect_t reference(issue_t t);
    expect_t e;
    int cls;
    logic fof = 1'b0;
    int data_bits;
    int index_bits;
    int sew_bits;
    int lmul8;
    int data8;
    int index8 = 8;
    int fields;
    int regs;
    int index_regs;
    int evl;
    int vlmax;
    bit reserved;
    bit uses_vtype;
    bit overlaps;
    bit legal;

    // class
    if (t.mop == 2'b01 || t.mop == 2'b11) cls = INDEXED;
    else if (t.mop == 2'b10) cls = STRIDED;
    else if (t.vs2 == 5'b01000) cls = WHOLE;
    else if (t.vs2 == 5'b01011) cls = MASK;
    else cls = UNIT;
    reserved = t.mew || width_bits(t.width) == 0;
    if (t.mop == 2'b00) begin
      if (t.vs2 == 5'b10000 && !t.store) fof = 1'b1;
      else if (t.vs2 != 5'b00000 && t.vs2 != 5'b01000 && t.vs2 != 5'b01011) reserved = 1;
    end
    if (cls == WHOLE) begin
      if (!(t.nf inside {3'd0, 3'd1, 3'd3, 3'd7}) || !t.vm) reserved = 1;
      if (t.store && t.width != 3'b000) reserved = 1;
    end
    if (cls == MASK && (t.width != 3'b000 || t.nf != 0 || !t.vm)) reserved = 1;
    uses_vtype = (cls != WHOLE);

    // element widths and register counts
    sew_bits = 8 << t.vsew[1:0];
    lmul8 = lmul_eighths(t.vlmul);
    index_bits = width_bits(t.width);
    fields = (cls == WHOLE || cls == MASK) ? 1 : t.nf + 1;
    case (cls)
      INDEXED: begin
        data_bits = sew_bits;
        data8 = lmul8;
        index8 = (lmul8 * index_bits) / sew_bits;
        if ((lmul8 * index_bits) % sew_bits != 0) index8 = 0;
      end
      WHOLE: begin
        data_bits = index_bits;
        data8 = 8 * (t.nf + 1);
      end
      MASK: begin
        data_bits = 8;
        data8 = 8;
      end
      default: begin
        data_bits = index_bits;
        data8 = (lmul8 * index_bits) / sew_bits;
        if ((lmul8 * index_bits) % sew_bits != 0) data8 = 0;
      end
    endcase
    regs = fields * ((data8 > 8) ? data8 / 8 : 1);
    index_regs = (index8 > 8) ? index8 / 8 : 1;
    vlmax = (lmul8 == 0) ? 0 : (VLEN * lmul8) / (8 * sew_bits);

    // destination against index and v0
    overlaps = (cls == INDEXED) && (t.vd < t.vs2 + index_regs) && (t.vs2 < t.vd + regs);
    legal = fields == 1
        && (data_bits == index_bits
            || (data_bits < index_bits && t.vd == t.vs2)
            || (data_bits > index_bits && index8 >= 8 && t.vs2 + index_regs == t.vd + regs));

    if (reserved) e.cause = RESERVED;
    else if (uses_vtype && (t.vill || t.vsew[2] || lmul8 == 0)) e.cause = VILL;
    else if ((uses_vtype && sew_bits > ELEN) || data_bits > ELEN
             || (cls == INDEXED && index_bits > ELEN))
      e.cause = SEW;
    else if (data8 < 1 || data8 > 64 || (cls == INDEXED && (index8 < 1 || index8 > 64)) || regs > 8)
      e.cause = EMUL;
    else if ((t.vd % ((data8 > 8) ? data8 / 8 : 1)) != 0 || t.vd + regs > 32
             || (cls == INDEXED && (t.vs2 % index_regs) != 0))
      e.cause = ALIGN;
    else if (!t.store && ((!t.vm && t.vd == 0) || (overlaps && !legal))) e.cause = OVERLAP;
    else if (uses_vtype && t.vl > vlmax) e.cause = VL;
    else e.cause = 0;

    // descriptor
    case (cls)
      WHOLE: evl = (t.nf + 1) * VLEN / data_bits;
      MASK: evl = (t.vl + 7) / 8;
      default: evl = t.vl;
    endcase
    e.desc = '0;
    e.desc[TAG_LSB+:TAG_W] = t.tag;
    e.desc[STORE_LSB] = t.store;
    e.desc[CLASS_LSB+:3] = 3'(cls);
    e.desc[FOF_LSB] = fof;
    e.desc[ORDERED_LSB] = (t.mop == 2'b11);
    e.desc[VM_LSB] = t.vm;
    e.desc[NF_LSB+:3] = 3'(fields - 1);
    e.desc[EEW_LSB+:3] = 3'(eew_code(data_bits));
    if (e.cause == 0) e.desc[EMUL_LSB+:3] = emul_field(data8);
    if (cls == INDEXED) begin
      e.desc[IDX_EEW_LSB+:3] = 3'(eew_code(index_bits));
      if (e.cause == 0) e.desc[IDX_EMUL_LSB+:3] = emul_field(index8);
    end
    e.desc[VD_LSB+:REG_W] = t.vd;
    e.desc[VS2_LSB+:REG_W] = t.vs2;
    e.desc[EVL_LSB+:VL_W] = VL_W'(evl);
    e.desc[VSTART_LSB+:VL_W] = t.vstart;
    e.desc[BASE_LSB+:ADDR_W] = t.base;
    e.desc[STRIDE_LSB+:ADDR_W] = t.stride;
    return e;
  endfunction

  // STIMULUS
  // Fields are drawn near the legal encodings, with every reserved one now
  // and then, and vl near VLMAX.

  function automatic issue_t random_issue();
    issue_t t;
    int pick;
    int lmul8;
    int sew_bits;
    int vlmax;
    logic [2:0] legal_widths[4] = '{3'b000, 3'b101, 3'b110, 3'b111};
    logic [4:0] umops[4] = '{5'b00000, 5'b01000, 5'b01011, 5'b10000};
    logic [2:0] whole_nf[4] = '{3'd0, 3'd1, 3'd3, 3'd7};

    t.tag   = 3'($urandom);
    t.store = 1'($urandom);
    t.mop   = 2'($urandom);
    t.vs2   = ($urandom_range(0, 9) == 0) ? 5'($urandom) : umops[$urandom_range(0, 3)];
    if (t.mop != 2'b00) t.vs2 = 5'($urandom);
    pick = $urandom_range(0, 9);
    if (t.mop == 2'b00 && t.vs2 == 5'b01000 && pick < 7) t.nf = whole_nf[$urandom_range(0, 3)];
    else t.nf = (pick < 5) ? 3'd0 : 3'($urandom);
    t.mew   = ($urandom_range(0, 30) == 0);
    t.width = ($urandom_range(0, 15) == 0) ? 3'($urandom) : legal_widths[$urandom_range(0, 3)];
    if (t.mop == 2'b00 && t.vs2 inside {5'b01000, 5'b01011} && $urandom_range(0, 1))
      t.width = 3'b000;
    t.vsew  = ($urandom_range(0, 20) == 0) ? 3'($urandom) : {1'b0, 2'($urandom)};
    t.vlmul = ($urandom_range(0, 20) == 0) ? 3'b100 : 3'($urandom);
    if (t.vlmul == 3'b100 && $urandom_range(0, 3) != 0) t.vlmul = 3'b000;
    t.vill = ($urandom_range(0, 30) == 0);
    lmul8 = lmul_eighths(t.vlmul);
    sew_bits = 8 << t.vsew[1:0];
    vlmax = (lmul8 == 0) ? 0 : (VLEN * lmul8) / (8 * sew_bits);
    pick = $urandom_range(0, 9);
    if (pick < 2) t.vl = VL_W'(vlmax);
    else if (pick < 3) t.vl = VL_W'(vlmax + 1);
    else if (pick < 4) t.vl = VL_W'($urandom_range(0, 8));
    else if (pick < 9) t.vl = VL_W'($urandom_range(0, (vlmax > 0) ? vlmax : 0));
    else t.vl = VL_W'($urandom);
    if (t.vl > VLEN) t.vl = VL_W'(VLEN);
    t.vstart = VL_W'($urandom_range(0, VLEN));
    t.vm = ($urandom_range(0, 3) != 0);
    pick = $urandom_range(0, 9);
    t.vd = (pick < 6) ? 5'($urandom_range(0, 7) * 4) : 5'($urandom);
    if (t.mop != 2'b00 && $urandom_range(0, 3) == 0) t.vs2 = t.vd + 5'($urandom_range(0, 3));
    t.base   = {$urandom, $urandom};
    t.stride = {$urandom, $urandom};
    return t;
  endfunction

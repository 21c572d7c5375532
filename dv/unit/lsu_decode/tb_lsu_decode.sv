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

  // GEOMETRY AND FIELDS
  localparam int VL_W = $clog2(VLEN) + 1;
  localparam int TAG_W = 3;
  localparam int REG_W = 5;
  localparam int ADDR_W = 64;
  localparam int CAUSE_W = 5;
  localparam int RANDOM_ISSUES = 60000;
  localparam int DIRECTED_ISSUES = 200;

  localparam int TAG_LSB = 0;
  localparam int STORE_LSB = TAG_LSB + TAG_W;
  localparam int CLASS_LSB = STORE_LSB + 1;
  localparam int FOF_LSB = CLASS_LSB + 3;
  localparam int ORDERED_LSB = FOF_LSB + 1;
  localparam int VM_LSB = ORDERED_LSB + 1;
  localparam int NF_LSB = VM_LSB + 1;
  localparam int EEW_LSB = NF_LSB + 3;
  localparam int EMUL_LSB = EEW_LSB + 3;
  localparam int IDX_EEW_LSB = EMUL_LSB + 3;
  localparam int IDX_EMUL_LSB = IDX_EEW_LSB + 3;
  localparam int VD_LSB = IDX_EMUL_LSB + 3;
  localparam int VS2_LSB = VD_LSB + REG_W;
  localparam int EVL_LSB = VS2_LSB + REG_W;
  localparam int VSTART_LSB = EVL_LSB + VL_W;
  localparam int BASE_LSB = VSTART_LSB + VL_W;
  localparam int STRIDE_LSB = BASE_LSB + ADDR_W;
  localparam int DESC_W = STRIDE_LSB + ADDR_W;

  // Classes and causes as the specification numbers them
  localparam int UNIT = 0;
  localparam int STRIDED = 1;
  localparam int INDEXED = 2;
  localparam int WHOLE = 3;
  localparam int MASK = 4;
  localparam int RESERVED = 16;
  localparam int VILL = 1;
  localparam int SEW = 2;
  localparam int EMUL = 3;
  localparam int ALIGN = 4;
  localparam int OVERLAP = 17;
  localparam int VL = 5;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic store;
    logic [1:0] mop;
    logic [4:0] vs2;
    logic [2:0] nf;
    logic mew;
    logic [2:0] width;
    logic [2:0] vsew;
    logic [2:0] vlmul;
    logic vill;
    logic [VL_W-1:0] vl;
    logic [VL_W-1:0] vstart;
    logic vm;
    logic [4:0] vd;
    logic [ADDR_W-1:0] base;
    logic [ADDR_W-1:0] stride;
  } issue_t;

  typedef struct {
    int cause;
    logic [DESC_W-1:0] desc;
  } expect_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic s_valid = 1'b0;  // driven at the falling edge
  wire s_ready;
  issue_t drive;
  wire m_valid;
  logic m_ready = 1'b0;
  wire [DESC_W-1:0] m_desc;
  wire m_error;
  wire [CAUSE_W-1:0] m_cause;

  int errors = 0;
  int checked = 0;
  int cause_seen[32];
  int class_seen[5];
  int ready_percent = 70;
  expect_t expected[$];

  always #5 clk = ~clk;

  dvr_lsu_decode #(
      .VLEN (VLEN),
      .LANES(LANES),
      .ELEN (ELEN)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_iss_valid(s_valid),
      .s_iss_ready(s_ready),
      .s_iss_tag(drive.tag),
      .s_iss_store(drive.store),
      .s_iss_mop(drive.mop),
      .s_iss_vs2(drive.vs2),
      .s_iss_nf(drive.nf),
      .s_iss_mew(drive.mew),
      .s_iss_width(drive.width),
      .s_iss_vsew(drive.vsew),
      .s_iss_vlmul(drive.vlmul),
      .s_iss_vill(drive.vill),
      .s_iss_vl(drive.vl),
      .s_iss_vstart(drive.vstart),
      .s_iss_vm(drive.vm),
      .s_iss_vd(drive.vd),
      .s_iss_base(drive.base),
      .s_iss_stride(drive.stride),
      .m_dec_valid(m_valid),
      .m_dec_ready(m_ready),
      .m_dec_desc(m_desc),
      .m_dec_error(m_error),
      .m_dec_cause(m_cause)
  );

  // REFERENCE DECODE
  // Written from the decode tables of the specification, in eighths of a
  // register so that no log2 arithmetic is shared with the design.

  `include "lsu_reference.svh"

  // One legal instruction of every class and width, then one refusal of
  // every cause, so that no cause depends on the random draw.
  function automatic issue_t directed_issue(int n);
    issue_t t;
    t = '{
        tag: 3'(n),
        store: 1'(n / 20),
        mop: 2'b00,
        vs2: 5'b00000,
        nf: 3'd0,
        mew: 1'b0,
        width: 3'b110,
        vsew: 3'd2,
        vlmul: 3'b000,
        vill: 1'b0,
        vl: VL_W'(VLEN / 32),
        vstart: '0,
        vm: 1'b1,
        vd: 5'd8,
        base: 64'h1000,
        stride: 64'd4
    };
    case (n % 20)
      0:  ;  // vle32.v v8
      1:  t.mop = 2'b10;  // vlse32.v
      2: begin  // vluxei8.v v8, v16 at SEW 32
        t.mop   = 2'b01;
        t.vs2   = 5'd16;
        t.width = 3'b000;
      end
      3: begin  // vl2re64.v v8
        t.vs2 = 5'b01000;
        t.nf = 3'd1;
        t.width = (t.store ? 3'b000 : 3'b111);
      end
      4: begin  // vlm.v or vsm.v
        t.vs2 = 5'b01011;
        t.width = 3'b000;
        t.vl = VL_W'(VLEN / 32 - 1);
      end
      5: begin  // vlseg4e16.v v8 at LMUL 2, SEW 16
        t.nf = 3'd3;
        t.width = 3'b101;
        t.vsew = 3'd1;
        t.vlmul = 3'b001;
      end
      6: begin  // vle8ff.v at LMUL 1/8
        t.vs2 = (t.store ? 5'b00000 : 5'b10000);
        t.width = 3'b000;
        t.vsew = 3'd0;
        t.vlmul = 3'b101;
        t.vl = VL_W'(VLEN / 64);
      end
      7:  t.mew = 1'b1;  // reserved
      8:  t.vs2 = 5'b00011;  // reserved lumop
      9:  t.vill = 1'b1;
      10: t.vlmul = 3'b100;  // reserved vlmul
      11: t.width = 3'b111;  // EEW 64, refused at ELEN 32
      12: begin  // vle32.v at LMUL 8, or vluxei32.v v8, (a0), v8
        t.vlmul = 3'b011;
        t.vl = VL_W'(VLEN / 4);
        if (t.store) begin
          t.mop = 2'b01;
          t.vs2 = 5'd8;
          t.store = 1'b0;
          t.vlmul = 3'b000;
          t.vl = VL_W'(VLEN / 32);
        end
      end
      13: begin  // EMUL 16
        t.width = 3'b111;
        t.vsew  = 3'd0;
        t.vlmul = 3'b001;
      end
      14: begin  // v9 at LMUL 2
        t.vd = 5'd9;
        t.vlmul = 3'b001;
      end
      15: begin  // segment group past v31
        t.nf = 3'd3;
        t.vd = 5'd30;
      end
      16: t.vm = 1'b0;  // masked load into v8 is legal, into v0 is not
      17: begin
        t.vm = 1'b0;
        t.vd = 5'd0;
      end
      18: t.vl = VL_W'(VLEN / 32 + 1);
      default: begin  // vluxseg2ei32 overlapping its index
        t.mop = 2'b11;
        t.nf  = 3'd1;
        t.vs2 = 5'd9;
      end
    endcase
    return t;
  endfunction

  // CHECKS

  function automatic string field_diff(logic [DESC_W-1:0] seen, logic [DESC_W-1:0] want);
    string text = "";
    if (seen[CLASS_LSB+:3] != want[CLASS_LSB+:3]) text = {text, " class"};
    if (seen[EEW_LSB+:3] != want[EEW_LSB+:3]) text = {text, " eew"};
    if (seen[EMUL_LSB+:3] != want[EMUL_LSB+:3]) text = {text, " emul"};
    if (seen[IDX_EEW_LSB+:3] != want[IDX_EEW_LSB+:3]) text = {text, " index eew"};
    if (seen[IDX_EMUL_LSB+:3] != want[IDX_EMUL_LSB+:3]) text = {text, " index emul"};
    if (seen[NF_LSB+:3] != want[NF_LSB+:3]) text = {text, " nf"};
    if (seen[EVL_LSB+:VL_W] != want[EVL_LSB+:VL_W]) text = {text, " evl"};
    if (seen != want && text == "") text = " pass-through fields";
    return text;
  endfunction

  always @(posedge clk) begin
    if (rst_n && m_valid && m_ready) begin
      expect_t want;
      if (expected.size() == 0) begin
        $display("ERROR: descriptor with none expected");
        errors++;
      end else begin
        want = expected.pop_front();
        checked++;
        cause_seen[want.cause]++;
        if (want.cause == 0) class_seen[want.desc[CLASS_LSB+:3]]++;
        if (m_error != (want.cause != 0) || m_cause != CAUSE_W'(want.cause)) begin
          $display("ERROR: cause %0d error %0d, expected cause %0d (descriptor %h)", m_cause,
                   m_error, want.cause, want.desc);
          errors++;
        end else if (want.cause == 0 && m_desc != want.desc) begin
          $display("ERROR: descriptor differs in%s: %h, expected %h", field_diff(m_desc, want.desc
                   ), m_desc, want.desc);
          errors++;
        end
      end
    end
  end

  // A descriptor offered and not taken holds.
  logic held_valid = 1'b0;
  logic [DESC_W-1:0] held_desc;
  logic [CAUSE_W-1:0] held_cause;

  always @(posedge clk) begin
    if (held_valid && rst_n && (!m_valid || m_desc != held_desc || m_cause != held_cause)) begin
      $display("ERROR: a descriptor changed or went away before it was taken");
      errors++;
    end
    held_valid <= rst_n && m_valid && !m_ready;
    held_desc  <= m_desc;
    held_cause <= m_cause;
  end

  always @(posedge clk) begin
    if (!rst_n && (s_ready || m_valid)) begin
      $display("ERROR: ready or valid in reset");
      errors++;
    end
  end

  always @(posedge clk) m_ready <= ($urandom_range(0, 99) < ready_percent);

  always @(posedge clk) begin
    if (rst_n && s_valid && s_ready) expected.push_back(reference(drive));
  end

  // SEQUENCES
  // Inputs change at the falling edge, so a ready seen there holds until the
  // rising edge that takes the issue.

  task automatic send(issue_t t);
    @(negedge clk);
    drive   = t;
    s_valid = 1'b1;
    #1;
    while (!s_ready) begin
      @(negedge clk);
      #1;
    end
  endtask

  task automatic pause();
    @(negedge clk);
    s_valid = 1'b0;
  endtask

  task automatic drain();
    int wait_cycles = 0;
    pause();
    while (expected.size() != 0 && wait_cycles < 1000) begin
      @(posedge clk);
      wait_cycles++;
    end
    if (expected.size() != 0) begin
      $display("ERROR: %0d descriptors never came", expected.size());
      errors++;
    end
  endtask

  initial begin
    int reset_at;
    static int required[8] = '{0, VILL, SEW, EMUL, ALIGN, VL, RESERVED, OVERLAP};

    drive = directed_issue(0);
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    for (int n = 0; n < DIRECTED_ISSUES; n++) send(directed_issue(n));
    drain();

    // Reset in mid-traffic drops what is in the stage.
    reset_at = RANDOM_ISSUES / 2;
    for (int n = 0; n < RANDOM_ISSUES; n++) begin
      if (n == reset_at) begin
        pause();
        rst_n = 1'b0;
        repeat (2) @(negedge clk);
        expected.delete();

        // An issue in the first cycle after reset is taken.
        rst_n   = 1'b1;
        drive   = random_issue();
        s_valid = 1'b1;
        #1;
        if (!s_ready) begin
          $display("ERROR: no issue taken in the first cycle after reset");
          errors++;
        end
        while (!s_ready) begin
          @(negedge clk);
          #1;
        end
      end
      if (n % 5000 == 0) ready_percent = (ready_percent == 100) ? 30 : ready_percent + 35;
      if ($urandom_range(0, 3) == 0) pause();
      send(random_issue());
    end
    ready_percent = 100;
    drain();

    // SEW above ELEN is a reserved vsew at ELEN 64, which refuses as VILL.
    foreach (required[k]) begin
      if (cause_seen[required[k]] == 0 && !(required[k] == SEW && ELEN == 64)) begin
        $display("ERROR: cause %0d never seen", required[k]);
        errors++;
      end
    end
    for (int c = 0; c < 5; c++) begin
      if (class_seen[c] == 0) begin
        $display("ERROR: no legal instruction of class %0d", c);
        errors++;
      end
    end
    $display(
        "checked %0d descriptors: causes none %0d, reserved %0d, vill %0d, sew %0d, emul %0d, align %0d, overlap %0d, vl %0d",
        checked, cause_seen[0], cause_seen[RESERVED], cause_seen[VILL], cause_seen[SEW],
        cause_seen[EMUL], cause_seen[ALIGN], cause_seen[OVERLAP], cause_seen[VL]);
    if (errors == 0 && checked > RANDOM_ISSUES / 2) $display("PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

endmodule
